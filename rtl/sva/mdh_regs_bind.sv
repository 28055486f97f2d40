// Binds the register-slave checker to mdh_regs (simulation and lint only).
bind mdh_regs mdh_regs_chk #(
  .NumBus  (NumBus),
  .RspDepth(RspDepth),
  .CmdW    ($bits(mdh_pkg::cmd_t))
) u_regs_chk (
  .clk_i,
  .rst_ni,
  .wbs_cyc_i,
  .wbs_stb_i,
  .wbs_stall_o,
  .wbs_ack_o,
  .wbs_err_o,
  .bus_req({dma_bus.req, tx_cfg_bus.req, rx_cfg_bus.req, tx_map_bus.req, rx_map_bus.req}),
  .bus_gnt(bus_gnt),
  .bus_rvalid(bus_rvalid),
  .bus_we({dma_bus.we, tx_cfg_bus.we, rx_cfg_bus.we, tx_map_bus.we, rx_map_bus.we}),
  .bus_addr({dma_bus.addr, tx_cfg_bus.addr, rx_cfg_bus.addr, tx_map_bus.addr, rx_map_bus.addr}),
  .bus_wdata({
    dma_bus.wdata, tx_cfg_bus.wdata, rx_cfg_bus.wdata, tx_map_bus.wdata, rx_map_bus.wdata
  }),
  .cmd_valid(cmd.valid),
  .cmd_ready(cmd.ready),
  .cmd_data(cmd.data),
  .rq_count(8'(rq_count_q))
);
