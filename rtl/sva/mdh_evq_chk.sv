// Checker bound to mdh_evq: source and fenced-write handshakes, answers only for
// outstanding writes, the producer never passing the consumer, EQ_EN / EQ_BUSY,
// events lost at the sources counted, and IRQ_STATUS.LOA set exactly at losses of
// alignment. Simulation only.
module mdh_evq_chk
  import mdh_pkg::*;
#(
  parameter int unsigned NumSrc  = 7,
  parameter int unsigned NumLost = 1
) (
  input logic                 clk_i,
  input logic                 rst_ni,
  input logic   [NumLost-1:0] lost_i,
  input logic                 lost_pend,
  input logic   [       15:0] eq_lost,
  input logic                 irq_ovf,
  input logic                 align_loss,
  input logic                 irq_loa,
  input logic                 irq_loa_w1c,
  input logic   [ NumSrc-1:0] src_valid,
  input logic   [ NumSrc-1:0] src_ready,
  input event_t [ NumSrc-1:0] src_data,
  input logic                 wr_valid,
  input logic                 wr_ready,
  input logic   [       31:0] wr_addr,
  input logic   [       31:0] wr_data,
  input logic                 wr_dep_valid,
  input logic   [   TagW-1:0] wr_dep_tag,
  input logic                 done_valid,
  input logic                 cfg_wr,
  input logic                 alloc,
  input logic   [       15:0] alloc_cnt,
  input logic   [       15:0] prod_cnt,
  input logic   [       15:0] cons_cnt,
  input logic   [       16:0] qsize,
  input logic                 eq_en,
  input logic                 eq_busy
);
  logic [15:0] used;
  assign used = alloc_cnt - cons_cnt;

  for (genvar i = 0; i < int'(NumSrc); i++) begin : gen_src
    a_src_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        src_valid[i] && !src_ready[i] |=> src_valid[i] && $stable(
        src_data[i]
    ));
  end

  a_wr_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_valid && !wr_ready |=> wr_valid && $stable(
      wr_addr
  ) && $stable(
      wr_data
  ) && $stable(
      wr_dep_valid
  ) && $stable(
      wr_dep_tag
  ));
  // One answer per write in flight.
  a_done_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_valid |-> alloc_cnt != prod_cnt);
  // The queue moves only with the writer off and no write outstanding (EQ_BUSY = 0).
  a_cfg_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cfg_wr |-> !eq_en && !eq_busy);
  // While EQ_EN = 0 nothing is written.
  a_off_no_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc |-> eq_en);
  // An entry is written only into a free slot.
  // An event lost at a source shows in EQ_LOST and IRQ_STATUS.OVERFLOW, and an
  // OVERFLOW event will report it.
  a_src_lost_counted :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lost_i != '0 |=> ##1 lost_pend && irq_ovf && (eq_lost != '0))
  else $error("an event lost at a source was not counted");
  // IRQ_STATUS.LOA follows the highway bank's loss pulse, whether or not its event
  // survives the pending flag, and nothing else sets it.
  a_loa_set :
  assert property (@(posedge clk_i) disable iff (!rst_ni) align_loss |=> irq_loa)
  else $error("a loss of alignment did not set IRQ_STATUS.LOA");
  a_loa_cause :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !irq_loa ##1 irq_loa |-> $past(
      align_loss
  ))
  else $error("IRQ_STATUS.LOA set without a loss of alignment");
  a_loa_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) irq_loa && !irq_loa_w1c |=> irq_loa)
  else $error("IRQ_STATUS.LOA cleared without a write of 1");
  a_no_pass_consumer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      alloc && !cfg_wr |-> {1'b0, used} < qsize);
endmodule
