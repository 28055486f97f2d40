// Line-card configuration: 16 highways x 128 timeslots at 8.192 Mbit/s, 1,024 channels.
// Exactly one mdh_cfg_*.sv is in a file list; it fixes every size in the design.
package mdh_cfg_pkg;
  parameter int unsigned NumHighways = 16;
  parameter int unsigned NumSlots = 128;
  parameter int unsigned NumChannels = 1024;
  parameter int unsigned PoolBytes = 16384;
  // Core cycles without a receive word before CLK_LOSS (25.6 us at 80 MHz, over four words).
  parameter int unsigned ClkLossCycles = 2048;
endpackage
