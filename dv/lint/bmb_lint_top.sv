// Lint top: one build of bmb_tcspc, selected by Build (0 default, 1 small, 2 wide), with
// every input but clock and reset tied to zero and every output left open
module bmb_lint_top #(
  parameter int unsigned Build = 0
) (
  input logic clk_i,
  input logic rst_ni
);

  /* verilator lint_off PINCONNECTEMPTY */
  bmb_tcspc #(
    .Cfg(bmb_pkg::build_cfg(Build))
  ) u_tcspc (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .ev_valid_i     ('0),
    .ev_pixel_i     ('0),
    .ev_time_i      ('0),
    .ev_parity_i    ('0),
    .mk_valid_i     (1'b0),
    .mk_seq_i       ('0),
    .mk_parity_i    (1'b0),
    .m_axi_awid_o   (),
    .m_axi_awaddr_o (),
    .m_axi_awlen_o  (),
    .m_axi_awsize_o (),
    .m_axi_awburst_o(),
    .m_axi_awlock_o (),
    .m_axi_awcache_o(),
    .m_axi_awprot_o (),
    .m_axi_awqos_o  (),
    .m_axi_awvalid_o(),
    .m_axi_awready_i(1'b0),
    .m_axi_wdata_o  (),
    .m_axi_wstrb_o  (),
    .m_axi_wlast_o  (),
    .m_axi_wvalid_o (),
    .m_axi_wready_i (1'b0),
    .m_axi_bid_i    ('0),
    .m_axi_bresp_i  ('0),
    .m_axi_bvalid_i (1'b0),
    .m_axi_bready_o (),
    .psel_i         (1'b0),
    .penable_i      (1'b0),
    .pwrite_i       (1'b0),
    .paddr_i        ('0),
    .pwdata_i       ('0),
    .pstrb_i        ('0),
    .pprot_i        ('0),
    .prdata_o       (),
    .pready_o       (),
    .pslverr_o      (),
    .irq_o          ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

endmodule
