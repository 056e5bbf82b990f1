// Frame bounds of the sequencer and the index of a marker within the running frame. The
// bounds follow the registers between frames and stay frozen inside one, so a count written
// mid-frame never moves a boundary. They also hold while the frame-end decision of the last
// marker is still being finished.
module bmb_seq_bounds
  import bmb_pkg::*;
#(
    parameter int unsigned TailBits = 27,
    parameter int unsigned CyclesPerShot = 1125
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  freeze_i,
    input  logic   [ SeqBits-1:0] coarse_shots_i,
    input  logic   [ SeqBits-1:0] gap_shots_i,
    input  logic   [ SeqBits-1:0] fine_shots_i,
    input  logic   [ SeqBits-1:0] seq_i,
    input  logic   [ SeqBits-1:0] first_i,
    output logic   [ SeqBits-1:0] index_o,
    output phase_e                index_phase_o,
    output logic                  before_end_o,
    output logic                  before_next_gap_o,
    output logic                  on_frame_end_o,
    output logic   [ SeqBits-1:0] frame_end_o,
    output logic   [ SeqBits-1:0] first_next_o,
    output logic   [TailBits-1:0] tail_cycles_o
);

  localparam int unsigned BoundBits = SeqBits + 1;

  logic [  SeqBits-1:0] coarse_end_q;
  logic [  SeqBits-1:0] gap_end_q;
  logic [  SeqBits-1:0] frame_end_q;
  logic [BoundBits-1:0] next_coarse_end_q;
  logic [ TailBits-1:0] tail_cycles_q;
  logic [  SeqBits-1:0] first_next_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      coarse_end_q      <= '0;
      gap_end_q         <= '0;
      frame_end_q       <= '0;
      next_coarse_end_q <= '0;
      tail_cycles_q     <= '0;
    end else if (!freeze_i) begin
      coarse_end_q <= coarse_shots_i;
      gap_end_q <= coarse_shots_i + gap_shots_i;
      frame_end_q <= coarse_shots_i + gap_shots_i + fine_shots_i;
      next_coarse_end_q <= {1'b0, coarse_shots_i} + {1'b0, coarse_shots_i}
                         + {1'b0, gap_shots_i} + {1'b0, fine_shots_i};
      tail_cycles_q <= TailBits'(gap_end_q) * TailBits'(CyclesPerShot);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_next_q <= '0;
    end else begin
      first_next_q <= first_i + frame_end_q;
    end
  end

  // Marker index
  logic [SeqBits-1:0] index;

  assign index = seq_i - first_i;

  always_comb begin
    if (index < coarse_end_q) begin
      index_phase_o = PhaseCoarse;
    end else if (index < gap_end_q) begin
      index_phase_o = PhaseGap;
    end else begin
      index_phase_o = PhaseFine;
    end
  end

  assign index_o = index;
  assign before_end_o = index < frame_end_q;
  assign before_next_gap_o = {1'b0, index} < next_coarse_end_q;
  assign on_frame_end_o = index == frame_end_q;
  assign frame_end_o = frame_end_q;
  assign first_next_o = first_next_q;
  assign tail_cycles_o = tail_cycles_q;

  // Assertions
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) freeze_i |=> $stable(frame_end_q));
`endif

endmodule
