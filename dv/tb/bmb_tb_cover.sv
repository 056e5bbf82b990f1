// Cover points of the test plan, bound into the top level
module bmb_tb_cover_points (
  input logic clk_i,
  input logic rst_ni,
  input logic m_axi_wvalid_o,
  input logic m_axi_wready_i,
  input logic m_axi_wlast_o,
  input logic irq_o
);

  cp_ring_burst_end: cover property (@(posedge clk_i) disable iff (!rst_ni)
    m_axi_wvalid_o && m_axi_wready_i && m_axi_wlast_o);

  cp_irq_raised: cover property (@(posedge clk_i) disable iff (!rst_ni) $rose(irq_o));

endmodule

bind bmb_tcspc bmb_tb_cover_points u_tb_cover_points (
  .clk_i          (clk_i),
  .rst_ni         (rst_ni),
  .m_axi_wvalid_o (m_axi_wvalid_o),
  .m_axi_wready_i (m_axi_wready_i),
  .m_axi_wlast_o  (m_axi_wlast_o),
  .irq_o          (irq_o)
);
