// Checker bound to mdh_cmd: stream handshakes of every port and the table rules
// (no command taken while full or during a reset). Simulation only.
module mdh_cmd_chk
  import mdh_pkg::*;
#(
  parameter int unsigned NumEnt = 8
) (
  input logic                  clk_i,
  input logic                  rst_ni,
  input logic                  cmd_valid,
  input logic                  cmd_ready,
  input cmd_t                  cmd_data,
  input logic                  rx_tok_valid,
  input logic                  rx_tok_ready,
  input cmd_t                  rx_tok_data,
  input logic                  tx_tok_valid,
  input logic                  tx_tok_ready,
  input cmd_t                  tx_tok_data,
  input logic                  dma_valid,
  input logic                  dma_ready,
  input dma_cmd_t              dma_data,
  input logic                  ev_valid,
  input logic                  ev_ready,
  input event_t                ev_data,
  input logic     [NumEnt-1:0] ent_valid,
  input logic     [NumEnt-1:0] ent_reset
);
  a_cmd_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmd_valid && !cmd_ready |=> cmd_valid && $stable(
      cmd_data
  ));
  a_rx_tok_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rx_tok_valid && !rx_tok_ready |=> rx_tok_valid && $stable(
      rx_tok_data
  ));
  a_tx_tok_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tx_tok_valid && !tx_tok_ready |=> tx_tok_valid && $stable(
      tx_tok_data
  ));
  a_dma_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dma_valid && !dma_ready |=> dma_valid && $stable(
      dma_data
  ));
  a_ev_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ev_valid && !ev_ready |=> ev_valid && $stable(
      ev_data
  ));
  // Tokens go to the engine of their direction; only CMD_DONE is posted here.
  a_rx_tok_dir :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rx_tok_valid |-> !rx_tok_data.dir);
  a_tx_tok_dir :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tx_tok_valid |-> tx_tok_data.dir);
  a_ev_type :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ev_valid |-> ev_data.ev_type == EvCmdDone && !ev_data.fenced);
  // Only a reset makes the executor wait; a full table stalls.
  a_take_rules :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmd_ready |-> !(&ent_valid) && (ent_reset == '0));
  a_cmd_op_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmd_valid |-> cmd_data.op inside {CmdStart, CmdStop, CmdAbort, CmdReset, CmdKick});
endmodule
