// Transpose buffer between the two one-dimensional stages. Blocks are written a
// beat at a time in raster order and read back a beat at a time in column
// order, so read beat j holds columns j*R to j*R+R-1 with R = 32/N. Each RAM
// word holds a 2×2 tile of the block (two lanes of two consecutive beats), and
// the tiles are skewed over 16 banks so that a write beat and a read beat touch
// every bank once. The two sets of a ping-pong pair share each register-file
// RAM as the top address bit: one set takes a block while the other is read.
`include "alr_assert.svh"

module alr_tq_tpose
  import alr_pkg::*;
  import alr_tq_pkg::*;
(
    input  logic      clk_i,
    input  logic      rst_ni,
    input  logic      clear_i,
    input  logic      in_valid_i,
    output logic      in_ready_o,
    input  lane_vec_t in_i,
    input  tq_meta_t  in_meta_i,
    output logic      out_valid_o,
    input  logic      out_ready_i,
    output lane_vec_t out_o,
    output tq_meta_t  out_meta_o
);

  localparam int unsigned Banks = Lanes / 2;
  localparam int unsigned BankW = $clog2(Banks);
  localparam int unsigned PairW = 4;
  localparam int unsigned Entries = 2 << PairW;
  localparam int unsigned EntryW = $clog2(Entries);
  localparam int unsigned WordW = 2 * CoefW;

  logic [1:0] full_q;
  logic wr_half_q;
  logic rd_half_q;
  logic [4:0] wr_beat_q;
  logic [4:0] rd_beat_q;
  tq_meta_t [1:0] meta_q;

  logic wr_fire;
  logic rd_fire;
  logic rd_last;

  // Read pipeline: bank read, then gather into a two-entry output queue that
  // always has room for the data on the bank ports
  logic read_valid_q;
  logic [4:0] read_beat_q;
  tq_meta_t read_meta_q;
  logic out_pop;
  logic [1:0] out_count;

  assign in_ready_o = !full_q[wr_half_q];
  assign wr_fire = in_valid_i && in_ready_o;
  assign out_pop = out_valid_o && out_ready_i;
  assign rd_fire = full_q[rd_half_q] && (32'(out_count) + 32'(read_valid_q) < 32'd2 + 32'(out_pop));
  assign rd_last = (32'(rd_beat_q) == beats_of(meta_q[rd_half_q].log2_size) - 1);

  // Control. A set is free again once its last beat has been read, because
  // the output queue takes that beat off the bank ports in the next cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      full_q    <= '0;
      wr_half_q <= 1'b0;
      rd_half_q <= 1'b0;
      wr_beat_q <= '0;
      rd_beat_q <= '0;
    end else if (clear_i) begin
      full_q    <= '0;
      wr_half_q <= 1'b0;
      rd_half_q <= 1'b0;
      wr_beat_q <= '0;
      rd_beat_q <= '0;
    end else begin
      if (wr_fire) begin
        if (in_meta_i.last) begin
          wr_half_q <= !wr_half_q;
          wr_beat_q <= '0;
        end else begin
          wr_beat_q <= wr_beat_q + 1'b1;
        end
      end
      if (rd_fire) begin
        if (rd_last) begin
          rd_half_q <= !rd_half_q;
          rd_beat_q <= '0;
        end else begin
          rd_beat_q <= rd_beat_q + 1'b1;
        end
      end
      for (int h = 0; h < 2; h++) begin
        if (wr_fire && in_meta_i.last && (wr_half_q == 1'(h))) begin
          full_q[h] <= 1'b1;
        end else if (rd_fire && rd_last && (rd_half_q == 1'(h))) begin
          full_q[h] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (wr_fire && in_meta_i.last) begin
      meta_q[wr_half_q] <= in_meta_i;
    end
  end

  // Shifts for an N×N block: R = 32/N rows per beat and M = N/2 words per
  // row of the word grid
  function automatic logic [2:0] rows_log2(input logic [2:0] log2_size);
    return 3'(5) - log2_size;
  endfunction

  function automatic logic [2:0] words_log2(input logic [2:0] log2_size);
    return log2_size - 3'(1);
  endfunction

  // Word taken by bank k from a write beat of pair d: word w holds lanes 2w
  // and 2w+1, and bank a*M + r takes word a*M + ((r - R*d) mod M)
  function automatic logic [BankW-1:0] write_word(
      input logic [2:0] log2_size, input logic [PairW-1:0] pair, input logic [BankW-1:0] bank);
    logic [BankW-1:0] mask;
    logic [BankW-1:0] column;
    mask   = BankW'((5'd1 << words_log2(log2_size)) - 5'd1);
    column = ((bank & mask) - BankW'(pair << rows_log2(log2_size))) & mask;
    return (bank & ~mask) | column;
  endfunction

  // Pair of write beats read by bank k for read pair j:
  // ((k mod M) / R - j) mod (M / R)
  function automatic logic [PairW-1:0] read_entry(
      input logic [2:0] log2_size, input logic [PairW-1:0] pair, input logic [BankW-1:0] bank);
    logic [BankW-1:0] mask;
    mask = BankW'((5'd1 << words_log2(log2_size)) - 5'd1);
    return PairW'((((bank & mask) >> rows_log2(
        log2_size
    )) - pair) & (mask >> rows_log2(
        log2_size
    )));
  endfunction

  // Source of output lane h*N + row of read beat j: column x = j*R + h lies
  // in word column x/2 at sample x mod 2, and the row picks the write pair,
  // the half (which beat of the pair) and the row group inside the beat
  typedef struct packed {
    logic [BankW-1:0] bank;
    logic             half;
    logic sample;
  } word_sel_t;

  function automatic word_sel_t read_source(input logic [2:0] log2_size, input logic [4:0] beat,
                                            input logic [4:0] lane);
    logic [5:0] size_mask;
    logic [5:0] group_mask;
    logic [5:0] word_mask;
    logic [5:0] row;
    logic [5:0] column;
    logic [5:0] pair;
    logic [5:0] group;
    word_sel_t sel;
    size_mask = (6'd1 << log2_size) - 6'd1;
    group_mask = (6'd1 << rows_log2(log2_size)) - 6'd1;
    word_mask = (6'd1 << words_log2(log2_size)) - 6'd1;
    row = 6'(lane) & size_mask;
    column = (6'(beat) << rows_log2(log2_size)) + (6'(lane) >> log2_size);
    pair = row >> (rows_log2(log2_size) + 3'd1);
    group = row & group_mask;
    sel.sample = column[0];
    sel.half = 1'(row >> rows_log2(log2_size));
    sel.bank = BankW'((group << words_log2(log2_size)) |
                      (((column >> 1) + (pair << rows_log2(log2_size))) & word_mask));
    return sel;
  endfunction

  // Banks. Bank k keeps its two halves in separate RAMs, so the even beat of a
  // pair writes one and the odd beat the other, and every read beat reads both
  // halves of every bank. Entry {set, pair} holds one word.
  logic [PairW-1:0] wr_pair;
  logic wr_odd;
  logic [PairW-1:0] rd_pair;
  logic [Banks-1:0][WordW-1:0] wr_word;
  logic [Banks-1:0][EntryW-1:0] rd_entry;
  logic [Banks-1:0][1:0][WordW-1:0] bank_rdata;

  assign wr_pair = wr_beat_q[4:1];
  assign wr_odd  = wr_beat_q[0];
  assign rd_pair = rd_beat_q[4:1];

  always_comb begin
    for (int k = 0; k < int'(Banks); k++) begin
      logic [BankW-1:0] word;
      word        = write_word(in_meta_i.log2_size, wr_pair, BankW'(k));
      wr_word[k]  = {in_i[2*word+1], in_i[2*word]};
      rd_entry[k] = {rd_half_q, read_entry(meta_q[rd_half_q].log2_size, rd_pair, BankW'(k))};
    end
  end

  for (genvar k = 0; k < Banks; k++) begin : g_bank
    for (genvar half = 0; half < 2; half++) begin : g_half
      alr_ram_1r1w #(
          .Width(WordW),
          .Depth(Entries)
      ) u_ram (
          .clk_i  (clk_i),
          .rst_ni (rst_ni),
          .we_i   (wr_fire && (wr_odd == 1'(half))),
          .waddr_i({wr_half_q, wr_pair}),
          .wdata_i(wr_word[k]),
          .re_i   (rd_fire),
          .raddr_i(rd_entry[k]),
          .rdata_o(bank_rdata[k][half])
      );
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
    end else if (clear_i) begin
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= rd_fire;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_fire) begin
      read_beat_q      <= rd_beat_q;
      read_meta_q      <= meta_q[rd_half_q];
      read_meta_q.last <= rd_last;
    end
  end

  lane_vec_t gathered;

  always_comb begin
    for (int l = 0; l < int'(Lanes); l++) begin
      word_sel_t sel;
      sel = read_source(read_meta_q.log2_size, read_beat_q, 5'(l));
      gathered[l] = bank_rdata[sel.bank][sel.half][sel.sample*CoefW+:CoefW];
    end
  end

  // Output queue: entry 0 is the output, entry 1 takes a beat while entry 0
  // waits
  logic [1:0] queue_valid_q;
  lane_vec_t [1:0] queue_data_q;
  tq_meta_t [1:0] queue_meta_q;

  assign out_count = 2'(queue_valid_q[0]) + 2'(queue_valid_q[1]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_valid_q <= '0;
    end else if (clear_i) begin
      queue_valid_q <= '0;
    end else begin
      if (out_pop) begin
        queue_valid_q[0] <= queue_valid_q[1] || read_valid_q;
        queue_valid_q[1] <= queue_valid_q[1] && read_valid_q;
      end else if (read_valid_q) begin
        queue_valid_q[0] <= 1'b1;
        queue_valid_q[1] <= queue_valid_q[0];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_pop) begin
      if (queue_valid_q[1]) begin
        queue_data_q[0] <= queue_data_q[1];
        queue_meta_q[0] <= queue_meta_q[1];
        queue_data_q[1] <= gathered;
        queue_meta_q[1] <= read_meta_q;
      end else begin
        queue_data_q[0] <= gathered;
        queue_meta_q[0] <= read_meta_q;
      end
    end else if (read_valid_q) begin
      if (queue_valid_q[0]) begin
        queue_data_q[1] <= gathered;
        queue_meta_q[1] <= read_meta_q;
      end else begin
        queue_data_q[0] <= gathered;
        queue_meta_q[0] <= read_meta_q;
      end
    end
  end

  assign out_valid_o = queue_valid_q[0];
  assign out_o = queue_data_q[0];
  assign out_meta_o = queue_meta_q[0];

  `ALR_ASSERT_KNOWN(tpose_in_valid_known, in_valid_i)
  `ALR_ASSERT(tpose_size_legal, in_valid_i |-> in_meta_i.log2_size inside {3'd3, 3'd4, 3'd5})
  `ALR_ASSERT(tpose_beat_count, wr_fire && in_meta_i.last |-> 32'(wr_beat_q) == beats_of(
                                in_meta_i.log2_size) - 1)
  // No entry is written before the block in it has been read, and no read
  // leaves the bank ports without a place in the output queue
  `ALR_ASSERT(tpose_no_overwrite, wr_fire |-> !full_q[wr_half_q])
  `ALR_ASSERT(tpose_sets_apart, wr_fire && full_q[rd_half_q] |-> wr_half_q != rd_half_q)
  `ALR_ASSERT(tpose_read_room, read_valid_q |-> !(&queue_valid_q) || out_pop)
  `ALR_COVER(tpose_cover_overlap, wr_fire && rd_fire)

endmodule
