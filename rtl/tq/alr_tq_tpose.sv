// Transpose buffer between the two one-dimensional stages. Blocks are written a
// beat at a time in raster order and read back a beat at a time in column
// order, so read beat j holds columns j*R to j*R+R-1 with R = 32/N. The
// storage is two sets of 32 single-port banks, one sample wide, used in turn:
// one set takes a block while the other is read. Sample (r, c) of an N×N
// block sits in bank ((r + c) mod N) + N*(r mod R) at address r/R, so a write
// beat and a read beat each touch every bank exactly once.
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

  localparam int unsigned Banks = Lanes;
  localparam int unsigned Entries = 32;
  localparam int unsigned EntryW = $clog2(Entries);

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
  logic read_half_q;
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

  // Block width N and rows per beat R as shifts
  function automatic logic [2:0] rows_log2(input logic [2:0] log2_size);
    return 3'(5) - log2_size;
  endfunction

  // Bank inputs: a write beat goes to address beat in every bank, lane
  // g*N + c of the beat into bank ((beat*R + g + c) mod N) + N*g
  function automatic logic [4:0] write_lane(input logic [2:0] log2_size, input logic [4:0] beat,
                                            input logic [4:0] bank);
    logic [4:0] mask;
    logic [4:0] group;
    logic [4:0] col;
    mask  = 5'((6'd1 << log2_size) - 6'd1);
    group = bank >> log2_size;
    col   = ((bank & mask) - (beat << rows_log2(log2_size)) - group) & mask;
    return (group << log2_size) | col;
  endfunction

  // Read beat j takes from bank kk + N*p the sample of column j*R + h and row
  // r, with h = (kk - p) mod R and r = (kk - j*R - h) mod N, at address r/R
  function automatic logic [4:0] read_addr(input logic [2:0] log2_size, input logic [4:0] beat,
                                           input logic [4:0] bank);
    logic [4:0] mask;
    logic [4:0] rows_mask;
    logic [4:0] rank;
    logic [4:0] part;
    logic [4:0] col_group;
    logic [4:0] row;
    mask      = 5'((6'd1 << log2_size) - 6'd1);
    rows_mask = 5'((6'd1 << rows_log2(log2_size)) - 6'd1);
    rank      = bank & mask;
    part      = bank >> log2_size;
    col_group = (rank - part) & rows_mask;
    row       = (rank - (beat << rows_log2(log2_size)) - col_group) & mask;
    return row >> rows_log2(log2_size);
  endfunction

  // Gather: output lane h*N + r takes bank ((r + j*R + h) mod N) + N*(r mod R)
  function automatic logic [4:0] read_bank(input logic [2:0] log2_size, input logic [4:0] beat,
                                           input logic [4:0] lane);
    logic [4:0] mask;
    logic [4:0] rows_mask;
    logic [4:0] col_group;
    logic [4:0] row;
    logic [4:0] rank;
    mask      = 5'((6'd1 << log2_size) - 6'd1);
    rows_mask = 5'((6'd1 << rows_log2(log2_size)) - 6'd1);
    col_group = lane >> log2_size;
    row       = lane & mask;
    rank      = (row + (beat << rows_log2(log2_size)) + col_group) & mask;
    return rank | ((row & rows_mask) << log2_size);
  endfunction

  lane_vec_t wr_data;
  logic [Banks-1:0][EntryW-1:0] rd_addr;

  always_comb begin
    for (int k = 0; k < int'(Banks); k++) begin
      wr_data[k] = in_i[write_lane(in_meta_i.log2_size, wr_beat_q, 5'(k))];
      rd_addr[k] = EntryW'(read_addr(meta_q[rd_half_q].log2_size, rd_beat_q, 5'(k)));
    end
  end

  // Two sets of banks; a set is only ever written or read in one cycle
  lane_vec_t [1:0] set_rdata;

  for (genvar set = 0; set < 2; set++) begin : g_set
    logic set_write;
    logic set_read;

    assign set_write = wr_fire && (wr_half_q == 1'(set));
    assign set_read  = rd_fire && (rd_half_q == 1'(set));

    for (genvar k = 0; k < Banks; k++) begin : g_bank
      alr_ram_sp #(
          .Width(CoefW),
          .Depth(Entries)
      ) u_bank (
          .clk_i  (clk_i),
          .rst_ni (rst_ni),
          .en_i   (set_write || set_read),
          .we_i   (set_write),
          .addr_i (set_write ? EntryW'(wr_beat_q) : rd_addr[k]),
          .wdata_i(wr_data[k]),
          .rdata_o(set_rdata[set][k])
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
      read_half_q      <= rd_half_q;
      read_beat_q      <= rd_beat_q;
      read_meta_q      <= meta_q[rd_half_q];
      read_meta_q.last <= rd_last;
    end
  end

  lane_vec_t gathered;

  always_comb begin
    for (int l = 0; l < int'(Lanes); l++) begin
      gathered[l] = set_rdata[read_half_q][read_bank(read_meta_q.log2_size, read_beat_q, 5'(l))];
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
  `ALR_ASSERT(tpose_read_room, read_valid_q |-> !(&queue_valid_q) || out_pop)
  `ALR_ASSERT(tpose_one_access, !(wr_fire && rd_fire && wr_half_q == rd_half_q))
  `ALR_COVER(tpose_cover_overlap, wr_fire && rd_fire)

endmodule
