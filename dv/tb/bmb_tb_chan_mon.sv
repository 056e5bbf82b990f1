// Observer of the unit channels inside the top, bound into bmb_tcspc
module bmb_tb_chan_mon
  import bmb_pkg::*;
(
  input logic       clk_i,
  input logic       rst_n,
  input logic       scan_valid,
  input scan_word_t scan,
  input logic       scan_ready,
  input logic       clip_valid,
  input clip_rpt_t  clip,
  input logic       ctx_valid,
  input ctx_t       ctx,
  input logic       res_valid,
  input rec_body_t  res,
  input logic       res_ready
);
  import bmb_tb_pkg::*;

  always @(posedge clk_i) begin
    if (tb_checks_on && rst_n && env_sb != null) begin
      // Reports go in before words. A pixel's clip report comes in the cycle after its last
      // word, so a report in the cycle of that word is a loss report of the empty engine and
      // must not take the word's expected clip count.
      if (clip_valid) begin
        env_sb.clip_report(clip);
        env_cover.clip_reports++;
      end
      if (scan_valid && scan_ready) begin
        env_sb.scan_word(scan);
        env_cover.scan_words++;
      end
      if (scan_valid && !scan_ready) env_cover.scan_stalls++;
      if (ctx_valid) begin
        env_sb.context_entry(ctx);
        env_cover.ctx_entries++;
      end
      if (res_valid && res_ready) env_sb.result(res);
      if (res_valid && !res_ready) env_cover.res_stalls++;
    end
  end
endmodule
