// Reset synchronizer: asserts asynchronously with rst_ni, releases at the second clock edge
// after rst_ni rises, so the reset tree leaves reset synchronously to clk_i
module bmb_rst_sync (
  input  logic clk_i,
  input  logic rst_ni,
  output logic rst_no
);

  logic meta_q, sync_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta_q <= 1'b0;
      sync_q <= 1'b0;
    end else begin
      meta_q <= 1'b1;
      sync_q <= meta_q;
    end
  end

  assign rst_no = sync_q;

  // Assertions
`ifndef SYNTHESIS
  // Reset reaches the output at once and holds while the input is low
  a_assert_async: assert property (@(posedge clk_i) !rst_ni |-> !rst_no);
  // Once released, the output stays released until the input falls
  a_no_glitch: assert property (@(posedge clk_i) disable iff (!rst_ni) !$fell(rst_no));
  // Release follows the first flop by one edge
  a_release_two_edges: assert property (@(posedge clk_i) disable iff (!rst_ni)
                                        $rose(rst_no) |-> $past(meta_q));
`endif

endmodule
