# Bound checker modules and their binds: simulation and lint only, never synthesis.
