// Receive prefetch of the master: streams the pool words of the work queue's
// head entry into a 3-word buffer (pool read latency 2 plus one word in hand),
// from which data beats are taken; a flush at the end of the entry drops the rest.
module mdh_wbm_rxpf
  import mdh_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,
  input logic start_i,  // stream n_i words from addr_i
  input logic [PoolAddrW-1:0] addr_i,
  input logic [BeatW-1:0] n_i,
  input logic flush_i,  // the entry ended: drop what is held or in flight
  mdh_poolrd_if.src pool,
  output logic valid_o,  // front word held
  output logic [31:0] data_o,
  output logic tag_o,
  input logic pop_i
);
  localparam int unsigned Depth = 3;

  logic active_q;
  logic [PoolAddrW-1:0] addr_q;
  logic [BeatW-1:0] left_q;
  logic [1:0] infl_q, drop_q, cnt_q, rd_q, wr_q;
  logic [31:0] data_q[Depth];
  logic tag_q[Depth];
  logic req_fire, keep, pop;
  logic [1:0] infl_after, drop_after;
  logic [2:0] room;

  function automatic logic [1:0] inc3(logic [1:0] p);
    return (p == 2'(Depth - 1)) ? 2'd0 : p + 2'd1;
  endfunction

  assign pop = pop_i && valid_o;
  // Request only with a place for the word: held + in flight + this one <= 3.
  assign room = 3'(Depth) - 3'(cnt_q) + 3'(pop) - 3'(infl_q);
  assign pool.valid = active_q && (left_q != '0) && (room != 3'd0);
  assign pool.addr = addr_q;
  assign req_fire = pool.valid && pool.ready;
  // Words of a flushed entry are dropped as they arrive.
  assign keep = pool.rvalid && (drop_q == 2'd0) && !flush_i;

  assign infl_after = infl_q + 2'(req_fire) - 2'(pool.rvalid);
  assign drop_after = drop_q - 2'(pool.rvalid && (drop_q != 2'd0));

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      left_q   <= '0;
      infl_q   <= '0;
      drop_q   <= '0;
      cnt_q    <= '0;
      rd_q     <= '0;
      wr_q     <= '0;
    end else begin
      infl_q <= infl_after;
      if (flush_i) begin
        active_q <= 1'b0;
        left_q   <= '0;
        drop_q   <= infl_after;
        cnt_q    <= '0;
        rd_q     <= '0;
        wr_q     <= '0;
      end else begin
        drop_q <= drop_after;
        if (start_i) begin
          active_q <= 1'b1;
          left_q   <= n_i;
        end else if (req_fire) begin
          left_q <= left_q - BeatW'(1);
        end
        cnt_q <= cnt_q + 2'(keep) - 2'(pop);
        if (keep) begin
          wr_q <= inc3(wr_q);
        end
        if (pop) begin
          rd_q <= inc3(rd_q);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      addr_q <= addr_i;
    end else if (req_fire) begin
      addr_q <= addr_q + PoolAddrW'(1);
    end
    if (keep) begin
      data_q[wr_q] <= pool.rdata;
      tag_q[wr_q]  <= pool.rtag;
    end
  end

  assign valid_o = cnt_q != 2'd0;
  assign data_o  = data_q[rd_q];
  assign tag_o   = tag_q[rd_q];
endmodule
