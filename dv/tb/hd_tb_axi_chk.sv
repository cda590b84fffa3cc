// =============================================================================
// hd_tb_axi_chk.sv
// Handshake assertions on one encoder AXI port
// =============================================================================

module hd_tb_axi_chk #(
    parameter string PORT = "a"
) (
    hd_tb_axi_if bus
);

  logic reset_seen;

  // Outputs are random until the first reset edge, so checks wait for it.
  // A plain always block is used because the flag also has an initial value.
  initial reset_seen = 1'b0;

  always @(posedge bus.clk) begin
    if (!bus.rst_n) reset_seen <= 1'b1;
  end

  // ---------------------------------------------------------------------------
  // VALID held with stable payload
  // ---------------------------------------------------------------------------

  aw_stable :
  assert property (@(posedge bus.clk) disable iff (!bus.rst_n || !reset_seen)
                   bus.awvalid && !bus.awready |=> bus.awvalid && $stable(
      {bus.awid, bus.awaddr, bus.awlen, bus.awsize, bus.awburst}
  ))
  else
    hd_tb_pkg::hd_tb_report::error(
        $sformatf("%s_aw: AWVALID dropped or payload changed before AWREADY", PORT));

  w_stable :
  assert property (@(posedge bus.clk) disable iff (!bus.rst_n || !reset_seen)
                   bus.wvalid && !bus.wready |=> bus.wvalid && $stable(
      {bus.wdata, bus.wstrb, bus.wlast}
  ))
  else
    hd_tb_pkg::hd_tb_report::error($sformatf(
                                   "%s_w: WVALID dropped or payload changed before WREADY", PORT));

  ar_stable :
  assert property (@(posedge bus.clk) disable iff (!bus.rst_n || !reset_seen)
                   bus.arvalid && !bus.arready |=> bus.arvalid && $stable(
      {bus.arid, bus.araddr, bus.arlen, bus.arsize, bus.arburst}
  ))
  else
    hd_tb_pkg::hd_tb_report::error(
        $sformatf("%s_ar: ARVALID dropped or payload changed before ARREADY", PORT));

  // ---------------------------------------------------------------------------
  // Read data and write responses never stall
  // ---------------------------------------------------------------------------

  r_ready :
  assert property (@(posedge bus.clk) disable iff (!bus.rst_n || !reset_seen)
                   bus.rvalid |-> bus.rready)
  else hd_tb_pkg::hd_tb_report::error($sformatf("%s_r: RREADY low while RVALID high", PORT));

  b_ready :
  assert property (@(posedge bus.clk) disable iff (!bus.rst_n || !reset_seen)
                   bus.bvalid |-> bus.bready)
  else hd_tb_pkg::hd_tb_report::error($sformatf("%s_b: BREADY low while BVALID high", PORT));

  // ---------------------------------------------------------------------------
  // Quiet in reset
  // ---------------------------------------------------------------------------

  reset_quiet :
  assert property (@(posedge bus.clk) disable iff (!reset_seen) !bus.rst_n && $past(
      !bus.rst_n
  ) |-> !(bus.awvalid || bus.wvalid || bus.arvalid || bus.rready || bus.bready))
  else
    hd_tb_pkg::hd_tb_report::error($sformatf("%s: VALID or READY output high during reset", PORT));

  // The interface datasheet keeps these outputs low for as long as rst_n is
  // low, so the first clock of a later reset is checked too.
  reset_entry_quiet :
  assert property (@(posedge bus.clk) disable iff (!reset_seen) !bus.rst_n
                   |-> !(bus.awvalid || bus.wvalid || bus.arvalid || bus.rready || bus.bready))
  else
    hd_tb_pkg::hd_tb_report::error($sformatf(
                                   "%s: VALID or READY output high in the first clock of reset", PORT));

endmodule
