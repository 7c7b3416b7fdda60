// Sends each group of samples to its destination: both rings, the source
// bank, the above line, or as a raw beat to the sequencer.
`include "alr_assert.svh"

module alr_fetch_dispatch
  import alr_pkg::*;
  import alr_fetch_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    input  logic  unit_valid_i,
    output logic  unit_ready_o,
    input  unit_t unit_i,

    output logic     ringa_valid_o,
    input  logic     ringa_ready_i,
    output ring_wr_t ringa_o,
    output logic     ringb_valid_o,
    input  logic     ringb_ready_i,
    output ring_wr_t ringb_o,

    output logic                src_valid_o,
    output logic [         1:0] src_bank_o,
    output logic [SrcAddrW-1:0] src_addr_o,
    output logic [SrcWordW-1:0] src_data_o,
    output logic                above_valid_o,
    output logic [         1:0] above_bank_o,
    output logic [         3:0] above_group_o,
    output logic [   WordW-1:0] above_data_o,

    output logic  raw_valid_o,
    output unit_t raw_o,

    output logic idle_o
);

  typedef logic [GroupSamples-1:0][PixW-1:0] word_t;

  function automatic logic [SlotW-1:0] slot_of(
      input logic [SlotW-1:0] start, input logic [3:0] index, input logic [SlotW:0] slots);
    logic [SlotW:0] sum;
    sum = (SlotW + 1)'(start) + (SlotW + 1)'(index);
    return (sum >= slots) ? SlotW'(sum - slots) : SlotW'(sum);
  endfunction

  // Input register
  logic  valid_q;
  unit_t unit_q;
  logic  done;
  logic  cr_pending_q;

  assign unit_ready_o = !valid_q || done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      unit_q  <= '0;
    end else if (clear_i) begin
      valid_q <= 1'b0;
    end else if (unit_ready_o) begin
      valid_q <= unit_valid_i;
      if (unit_valid_i) begin
        unit_q <= unit_i;
      end
    end
  end

  logic to_ring_a;
  logic to_ring_b;

  assign to_ring_a = valid_q && (unit_q.job.dest == DestRingLuma);
  assign to_ring_b = valid_q && ((unit_q.job.dest == DestRingLuma) ||
                                 (unit_q.job.dest == DestRingChroma));
  // A unit waits while the Cr half of a chroma row is being written
  assign done = valid_q && !cr_pending_q && (!to_ring_a || ringa_ready_i) &&
                (!to_ring_b || ringb_ready_i);

  // Rings
  assign ringa_valid_o = to_ring_a && !cr_pending_q && ringb_ready_i;
  assign ringa_o.slot = slot_of(unit_q.job.slot_a, unit_q.index, (SlotW + 1)'(RingASlots));
  assign ringa_o.row = unit_q.job.row;
  assign ringa_o.data = unit_q.pix;
  assign ringb_valid_o = to_ring_b && !cr_pending_q && (!to_ring_a || ringa_ready_i);
  assign ringb_o.slot = slot_of(unit_q.job.slot_b, unit_q.index, (SlotW + 1)'(RingBSlots));
  assign ringb_o.row = unit_q.job.row;
  assign ringb_o.data = unit_q.pix;

  // Source rows are gathered from four groups
  word_t [          2:0]           gather_q;
  word_t [          3:0]           row_words;
  logic  [ SrcWordW-1:0]           cr_word_q;
  logic  [          1:0]           cr_bank_q;
  logic  [ SrcAddrW-1:0]           cr_addr_q;
  logic                            row_done;
  logic  [CtuSize/2-1:0][PixW-1:0] cb_row;
  logic  [CtuSize/2-1:0][PixW-1:0] cr_row;

  assign row_words = {unit_q.pix, gather_q};
  assign row_done = done && (unit_q.index == 4'd3) &&
                    ((unit_q.job.dest == DestSrcLuma) || (unit_q.job.dest == DestSrcChroma));

  always_comb begin
    for (int i = 0; i < CtuSize / 2; i++) begin
      cb_row[i] = row_words[i/4][2*(i%4)];
      cr_row[i] = row_words[i/4][2*(i%4)+1];
    end
  end

  always_ff @(posedge clk_i) begin
    if (done && (unit_q.index < 4'd3)) begin
      gather_q[unit_q.index[1:0]] <= unit_q.pix;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cr_pending_q <= 1'b0;
      cr_word_q    <= '0;
      cr_bank_q    <= '0;
      cr_addr_q    <= '0;
    end else if (clear_i) begin
      cr_pending_q <= 1'b0;
    end else begin
      cr_pending_q <= row_done && (unit_q.job.dest == DestSrcChroma);
      if (row_done) begin
        cr_word_q <= SrcWordW'(cr_row);
        cr_bank_q <= unit_q.job.bank;
        cr_addr_q <= SrcAddrW'(SrcCrBase) + SrcAddrW'(unit_q.job.row[3:0]);
      end
    end
  end

  always_comb begin
    src_valid_o = cr_pending_q || row_done;
    src_bank_o  = cr_pending_q ? cr_bank_q : unit_q.job.bank;
    if (cr_pending_q) begin
      src_addr_o = cr_addr_q;
      src_data_o = cr_word_q;
    end else if (unit_q.job.dest == DestSrcChroma) begin
      src_addr_o = SrcAddrW'(SrcCbBase) + SrcAddrW'(unit_q.job.row[3:0]);
      src_data_o = SrcWordW'(cb_row);
    end else begin
      src_addr_o = SrcAddrW'(unit_q.job.row);
      src_data_o = row_words;
    end
  end

  // Above line and raw beats
  assign above_valid_o = done && (unit_q.job.dest == DestAbove);
  assign above_bank_o = unit_q.job.bank;
  assign above_group_o = unit_q.index;
  assign above_data_o = unit_q.pix;
  assign raw_valid_o = done && unit_q.job.raw;
  assign raw_o = unit_q;

  assign idle_o = !valid_q && !cr_pending_q;

  `ALR_ASSERT(
      src_index_range,
      valid_q && ((unit_q.job.dest == DestSrcLuma) || (unit_q.job.dest == DestSrcChroma)) |-> (unit_q.index < 4'd4))
  `ALR_ASSERT(above_index_range, above_valid_o |-> (above_group_o < 4'(AboveGroups)))
  `ALR_ASSERT(cr_write_alone, cr_pending_q |-> !row_done)

endmodule
