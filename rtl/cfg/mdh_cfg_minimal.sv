// Minimal configuration: 2 highways x 32 timeslots at 2.048 Mbit/s, 8 channels.
// Exactly one mdh_cfg_*.sv is in a file list; it fixes every size in the design.
package mdh_cfg_pkg;
  parameter int unsigned NumHighways = 2;
  parameter int unsigned NumSlots = 32;
  parameter int unsigned NumChannels = 8;
  parameter int unsigned PoolBytes = 2048;
  // Core cycles without a receive word before CLK_LOSS (102 us, over four word times at 2.048 MHz).
  parameter int unsigned ClkLossCycles = 8192;
endpackage
