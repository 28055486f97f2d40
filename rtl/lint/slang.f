// slang waivers, one per line with its reason.
// Width casts that are identities in one configuration are needed in the other.
-Wno-useless-cast
