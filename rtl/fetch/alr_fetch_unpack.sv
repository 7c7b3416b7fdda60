// Turns the read beats of each job into groups of 8 samples. Groups outside
// the picture are made here from the edge sample of the nearest fetched group,
// which is how the window and the source CTU get their padding.
`include "alr_assert.svh"

module alr_fetch_unpack
  import alr_pkg::*;
  import alr_fetch_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    input  logic                job_valid_i,
    output logic                job_ready_o,
    input  job_t                job_i,
    input  logic                beat_valid_i,
    output logic                beat_ready_o,
    input  logic [AxiDataW-1:0] beat_i,

    output logic  unit_valid_o,
    input  logic  unit_ready_i,
    output unit_t unit_o
);

  typedef logic [GroupSamples-1:0][PixW-1:0] word_t;

  function automatic logic signed [GroupW-1:0] clamp_group(input logic signed [GroupW-1:0] group,
                                                           input logic signed [GroupW-1:0] low,
                                                           input logic signed [GroupW-1:0] high);
    if (group < low) begin
      return low;
    end else if (group > high) begin
      return high;
    end
    return group;
  endfunction

  logic                     started_q;
  logic signed [GroupW-1:0] group_q;
  logic signed [GroupW-1:0] group;
  logic signed [GroupW-1:0] source;
  logic signed [GroupW-1:0] next_source;
  logic                     job_end;
  logic                     beat_end;
  logic                     fire;

  assign group = started_q ? group_q : job_i.first;
  assign source = clamp_group(group, job_i.clamp_lo, job_i.clamp_hi);
  assign next_source = clamp_group(group + 1'b1, job_i.clamp_lo, job_i.clamp_hi);
  assign job_end = (group == job_i.last);
  assign beat_end = job_end || (job_i.two_per_beat ? (next_source[GroupW-1:1] != source[GroupW-1:1])
                                                   : (next_source != source));

  assign unit_valid_o = job_valid_i && beat_valid_i;
  assign fire = unit_valid_o && unit_ready_i;
  assign job_ready_o = fire && job_end;
  assign beat_ready_o = fire && beat_end;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
      group_q   <= '0;
    end else if (clear_i) begin
      started_q <= 1'b0;
      group_q   <= '0;
    end else if (fire) begin
      started_q <= !job_end;
      group_q   <= group + 1'b1;
    end
  end

  // Samples of the group, then edge padding
  word_t fetched;
  word_t padded;

  always_comb begin
    for (int i = 0; i < GroupSamples; i++) begin
      if (job_i.two_per_beat) begin
        fetched[i] = PixW'(beat_i[(int'(source[0])*GroupSamples+i)*8+:8]);
      end else begin
        fetched[i] = beat_i[i*16+6+:PixW];
      end
    end

    padded = fetched;
    if (group < source) begin
      for (int i = 0; i < GroupSamples; i++) begin
        padded[i] = (job_i.pair_pad && i[0]) ? fetched[1] : fetched[0];
      end
    end else if (group > source) begin
      for (int i = 0; i < GroupSamples; i++) begin
        padded[i] = (job_i.pair_pad && !i[0]) ? fetched[GroupSamples-2] : fetched[GroupSamples-1];
      end
    end
  end

  always_comb begin
    unit_o       = '0;
    unit_o.job   = job_i;
    unit_o.index = 4'(group - job_i.first);
    unit_o.pix   = padded;
    unit_o.beat  = beat_i;
  end

  `ALR_ASSERT(job_range_ordered,
              job_valid_i |-> (job_i.first <= job_i.last) && (job_i.clamp_lo <= job_i.clamp_hi))
  `ALR_ASSERT(group_in_job, job_valid_i |-> (group <= job_i.last))
  `ALR_COVER(cover_left_pad, fire && (group < source))
  `ALR_COVER(cover_right_pad, fire && (group > source))

endmodule
