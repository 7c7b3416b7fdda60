// Transpose buffer between the two one-dimensional stages. Two halves take
// blocks in turn: a block is written a beat at a time in raster order and
// read back a beat at a time in column order, so beat j holds columns
// j*R to j*R+R-1 with R = 32/N. Every cell has its own write select, so one
// beat spreads over a column of the array and a read is a plain row select,
// which goes through an output register before the next stage's products.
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

  logic [1:0] full_q;
  logic wr_half_q;
  logic rd_half_q;
  logic [4:0] wr_beat_q;
  logic [4:0] rd_beat_q;
  tq_meta_t [1:0] meta_q;
  lane_vec_t [1:0][Lanes-1:0] mem_q;

  logic wr_fire;
  logic rd_fire;
  logic rd_last;

  assign in_ready_o = !full_q[wr_half_q];
  assign wr_fire = in_valid_i && in_ready_o;
  logic out_valid_q;
  lane_vec_t out_q;
  tq_meta_t out_meta_q;

  assign rd_fire = full_q[rd_half_q] && (!out_valid_q || out_ready_i);
  assign rd_last = (32'(rd_beat_q) == beats_of(meta_q[rd_half_q].log2_size) - 1);

  // Control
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

  // Scatter of one beat
  always_ff @(posedge clk_i) begin
    if (wr_fire) begin
      for (int size_log2 = 3; size_log2 <= 5; size_log2++) begin
        if (in_meta_i.log2_size == 3'(size_log2)) begin
          for (int l = 0; l < Lanes; l++) begin
            int size;
            int rows;
            int r;
            int c;
            size = 1 << size_log2;
            rows = Lanes / size;
            r = int'(wr_beat_q) * rows + l / size;
            c = l % size;
            mem_q[wr_half_q][c/rows][(c%rows)*size+r] <= in_i[l];
          end
        end
      end
    end
  end

  // Output register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (clear_i) begin
      out_valid_q <= 1'b0;
    end else if (rd_fire) begin
      out_valid_q <= 1'b1;
    end else if (out_ready_i) begin
      out_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_fire) begin
      out_q           <= mem_q[rd_half_q][rd_beat_q];
      out_meta_q      <= meta_q[rd_half_q];
      out_meta_q.last <= rd_last;
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_o = out_q;
  assign out_meta_o = out_meta_q;

  `ALR_ASSERT_KNOWN(tpose_in_valid_known, in_valid_i)
  `ALR_ASSERT(tpose_size_legal, in_valid_i |-> in_meta_i.log2_size inside {3'd3, 3'd4, 3'd5})
  `ALR_ASSERT(tpose_beat_count, wr_fire && in_meta_i.last |-> 32'(wr_beat_q) == beats_of(
                                in_meta_i.log2_size) - 1)

endmodule
