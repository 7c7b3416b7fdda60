// Frame-bit allowance of the CTU in S1. The cap of the picture, less the bits
// reported for CTUs up to n - 4 and less the forced form of every CTU after n,
// is what the guard in alr_md may still fill; it subtracts the CTUs in flight
// itself. The forced forms are counted by class (inside, last column, last
// row, corner), and alr_md also gets the fixed terms of the CTU's own bound.
`include "alr_assert.svh"

module alr_rc_guard
  import alr_pkg::*;
(
    // Only the rate-control and picture fields of the configuration are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                clear_i,
    input  alr_pkg::frame_cfg_t                 cfg_i,
    input  logic                                start_i,
    input  logic                                first_i,
    input  logic signed           [       47:0] fill_i,
    input  logic                  [CtuIdxW-1:0] ctu_idx_i,
    input  logic                  [CtuColW-1:0] ctu_x_i,
    input  logic                  [CtuRowW-1:0] ctu_y_i,
    input  logic                                use_bits_i,
    input  logic                  [       31:0] bits_i,
    output logic                                busy_o,
    output logic                  [       31:0] allow_o,
    output alr_pkg::guard_terms_t               terms_o
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned SumW = 48;
  localparam int unsigned CountW = CtuIdxW + 1;
  localparam int unsigned Stages = 5;

  // Bits of the bound
  localparam int unsigned RegularBits = 6;
  localparam int unsigned SaoMaxMain = 137;
  localparam int unsigned SaoMaxMain10 = 425;
  localparam int unsigned SaoOffBits = 24;
  localparam int unsigned CtuEndBits = 1;
  localparam int unsigned RowEndBits = 16;
  localparam int unsigned RowHeaderBits = 64;
  localparam int unsigned FirstHeaderP = 96;
  localparam int unsigned FirstHeaderIdr = 800;
  localparam int unsigned ForcedCuP = 47;
  localparam int unsigned ForcedCu8P = 53;
  localparam int unsigned ForcedCuI = 35;
  localparam int unsigned ForcedCu8I = 41;

  typedef logic signed [SumW-1:0] sum_t;
  typedef logic [CountW-1:0] count_t;
  typedef logic [GuardTermW-1:0] term_t;

  // Bins part of the forced form of a CTU whose inside is w8 x h8 blocks of 8.
  // Nodes that cross the edge split without a flag; whole 16x16 nodes are one
  // CU with a flag, and the rest of a crossing 16x16 node is 8x8 CUs.
  function automatic term_t forced_bins(input logic [2:0] w8, input logic [2:0] h8,
                                        input term_t cu_bits, input term_t cu8_bits);
    term_t total;
    logic [2:0] a;
    logic [2:0] b;
    total = '0;
    if (w8 == 3'd4 && h8 == 3'd4) begin
      total = term_t'(RegularBits) + cu_bits;
    end else begin
      for (int q = 0; q < 4; q++) begin
        a = (q % 2 == 0) ? ((w8 > 3'd2) ? 3'd2 : w8) : ((w8 > 3'd2) ? w8 - 3'd2 : 3'd0);
        b = (q / 2 == 0) ? ((h8 > 3'd2) ? 3'd2 : h8) : ((h8 > 3'd2) ? h8 - 3'd2 : 3'd0);
        if (a == 3'd2 && b == 3'd2) begin
          total += term_t'(RegularBits) + cu_bits;
        end else begin
          total += term_t'(a) * term_t'(b) * cu8_bits;
        end
      end
    end
    return total;
  endfunction

  logic fixed_mode;
  logic vbr_mode;
  logic intra;

  assign vbr_mode   = (cfg_i.rc_mode == RcVbr);
  assign fixed_mode = !vbr_mode && (cfg_i.rc_mode != RcCbr);
  assign intra      = (cfg_i.slice_type == SliceI);

  // Picture constants
  sum_t frame_cap_q;
  sum_t plan_q;
  count_t num_ctus_q;
  logic [2:0] last_w8_q;
  logic [2:0] last_h8_q;
  term_t cu_bits_q;
  term_t cu8_bits_q;
  term_t sao_max_q;
  term_t sao_off_q;
  term_t first_header_q;
  term_t inner_bins_q;
  term_t right_bins_q;
  term_t bottom_bins_q;
  term_t corner_bins_q;

  always_ff @(posedge clk_i) begin
    frame_cap_q <= vbr_mode ? sum_t'(cfg_i.rc_peak_bits) :
                   sum_t'(cfg_i.rc_frame_bits) + (sum_t'(cfg_i.rc_frame_bits) >>> 2);
    num_ctus_q <= count_t'(cfg_i.ctu_cols) * count_t'(cfg_i.ctu_rows);
    plan_q <= sum_t'(cfg_i.rc_frame_bits) + sum_t'(cfg_i.rc_ctu_bits) * sum_t'(num_ctus_q);
    last_w8_q <= (cfg_i.width[4:3] == 2'd0) ? 3'd4 : {1'b0, cfg_i.width[4:3]};
    last_h8_q <= (cfg_i.height[4:3] == 2'd0) ? 3'd4 : {1'b0, cfg_i.height[4:3]};
    cu_bits_q <= intra ? term_t'(ForcedCuI) : term_t'(ForcedCuP);
    cu8_bits_q <= intra ? term_t'(ForcedCu8I) : term_t'(ForcedCu8P);
    sao_max_q <= !cfg_i.sao_en ? '0 :
                 (cfg_i.bit_depth == 4'd10) ? term_t'(SaoMaxMain10) : term_t'(SaoMaxMain);
    sao_off_q <= cfg_i.sao_en ? term_t'(SaoOffBits) : '0;
    first_header_q <= intra ? term_t'(FirstHeaderIdr) : term_t'(FirstHeaderP);
    inner_bins_q <= forced_bins(3'd4, 3'd4, cu_bits_q, cu8_bits_q);
    right_bins_q <= forced_bins(last_w8_q, 3'd4, cu_bits_q, cu8_bits_q);
    bottom_bins_q <= forced_bins(3'd4, last_h8_q, cu_bits_q, cu8_bits_q);
    corner_bins_q <= forced_bins(last_w8_q, last_h8_q, cu_bits_q, cu8_bits_q);
  end

  // Buffer room, taken with the fullness at the start of the picture
  sum_t room_q;
  sum_t cap;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      room_q <= '0;
    end else if (start_i && first_i) begin
      room_q <= plan_q - sum_t'(fill_i);
    end
  end

  assign cap = (!vbr_mode && room_q < frame_cap_q) ? room_q : frame_cap_q;

  // The first picture after a reset is left free
  logic coded_q;
  logic fresh_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      coded_q <= 1'b0;
      fresh_q <= 1'b1;
    end else if (clear_i) begin
      coded_q <= 1'b0;
      fresh_q <= 1'b1;
    end else if (start_i && first_i) begin
      coded_q <= 1'b1;
      fresh_q <= !coded_q;
    end
  end

  // Bits reported so far
  sum_t spent_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spent_q <= '0;
    end else if (clear_i) begin
      spent_q <= '0;
    end else if (start_i) begin
      spent_q <= (first_i ? '0 : spent_q) + (use_bits_i ? sum_t'(bits_i) : '0);
    end
  end

  // Stage 1: CTUs after this one by class, rows ending and starting after it
  logic [Stages-1:0] stage_q;
  count_t later_q;
  count_t bottom_q;
  count_t right_q;
  logic corner_q;
  count_t ends_q;
  count_t starts_q;
  logic last_col_q;
  logic last_row_q;
  logic row_first_q;
  logic pic_first_q;

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      logic   not_last_col;
      logic   not_last_row;
      count_t cols;
      count_t rows;
      count_t x;
      count_t y;
      cols = count_t'(cfg_i.ctu_cols);
      rows = count_t'(cfg_i.ctu_rows);
      x = count_t'(ctu_x_i);
      y = count_t'(ctu_y_i);
      not_last_col = (x + count_t'(1) < cols);
      not_last_row = (y + count_t'(1) < rows);
      later_q  <= num_ctus_q - count_t'(ctu_idx_i) - count_t'(1);
      bottom_q <= not_last_row ? cols : cols - x - count_t'(1);
      corner_q <= not_last_row || not_last_col;
      if (not_last_col) begin
        right_q <= rows - y - count_t'(1);
      end else begin
        right_q <= (y + count_t'(2) < rows) ? rows - y - count_t'(2) : '0;
      end
      ends_q <= not_last_col ? rows - y : rows - y - count_t'(1);
      starts_q <= rows - y - count_t'(1);
      last_col_q <= !not_last_col;
      last_row_q <= !not_last_row;
      row_first_q <= (ctu_x_i == '0);
      pic_first_q <= (ctu_y_i == '0);
    end
  end

  // Stage 2: forced forms of each class, and the terms of this CTU
  sum_t inner_sum_q;
  sum_t right_sum_q;
  sum_t bottom_sum_q;
  sum_t other_sum_q;
  term_t own_bins;
  term_t end_bits;
  term_t header_bits;
  guard_terms_t terms_q;

  assign own_bins = forced_bins(
      last_col_q ? last_w8_q : 3'd4, last_row_q ? last_h8_q : 3'd4, cu_bits_q, cu8_bits_q
  );
  assign end_bits = last_col_q ? term_t'(RowEndBits) : term_t'(CtuEndBits);
  assign header_bits = !row_first_q ? '0 : pic_first_q ? first_header_q : term_t'(RowHeaderBits);

  always_ff @(posedge clk_i) begin
    if (stage_q[0]) begin
      count_t inner;
      inner = later_q - bottom_q - right_q;
      inner_sum_q <= sum_t'(inner) * sum_t'(inner_bins_q);
      right_sum_q <= sum_t'(right_q) * sum_t'(right_bins_q);
      bottom_sum_q <= (sum_t'(bottom_q) - sum_t'(corner_q)) * sum_t'(bottom_bins_q) +
          (corner_q ? sum_t'(corner_bins_q) : '0);
      other_sum_q <= sum_t'(later_q) * (sum_t'(sao_off_q) + sum_t'(CtuEndBits)) +
          sum_t'(ends_q) * (sum_t'(RowEndBits) - sum_t'(CtuEndBits)) +
          sum_t'(starts_q) * sum_t'(RowHeaderBits);
      terms_q.forced_ctu <= own_bins + sao_off_q + end_bits + header_bits;
      terms_q.fixed <= end_bits + header_bits;
      terms_q.sao_max <= sao_max_q;
      terms_q.sao_off <= sao_off_q;
      terms_q.forced_cu <= cu8_bits_q;
    end
  end

  // Stage 3: reserve of the later CTUs
  sum_t reserve_q;

  always_ff @(posedge clk_i) begin
    if (stage_q[1]) begin
      reserve_q <= inner_sum_q + right_sum_q + bottom_sum_q + other_sum_q;
    end
  end

  // Stage 4: what is left of the cap
  sum_t left_q;

  always_ff @(posedge clk_i) begin
    if (stage_q[2]) begin
      left_q <= cap - spent_q - reserve_q;
    end
  end

  // Stage 5: allowance, clipped to 32 bits
  logic [31:0] allow;
  logic [31:0] allow_q;

  always_comb begin
    if (fixed_mode || fresh_q || left_q > sum_t'(32'hFFFF_FFFF)) begin
      allow = '1;
    end else if (left_q < 0) begin
      allow = '0;
    end else begin
      allow = left_q[31:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= '0;
      allow_q <= '1;
    end else if (clear_i) begin
      stage_q <= '0;
      allow_q <= '1;
    end else begin
      stage_q <= {stage_q[Stages-2:0], start_i};
      if (stage_q[3]) begin
        allow_q <= allow;
      end
    end
  end

  assign busy_o  = |stage_q[3:0];
  assign allow_o = allow_q;
  assign terms_o = terms_q;

  `ALR_ASSERT(guard_one_ctu, busy_o |-> !start_i)
  `ALR_ASSERT(guard_later_classes, stage_q[0] |-> later_q >= bottom_q + right_q)
  `ALR_ASSERT(guard_corner_counted, stage_q[0] && corner_q |-> bottom_q != '0)
  `ALR_ASSERT_KNOWN(guard_allow_known, stage_q[4] ? allow_o : '0)

endmodule
