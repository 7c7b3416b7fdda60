// Scene-cut detection. The CTU activity of every picture is kept in a table by
// coding index, and each CTU is compared with its entry from the previous
// picture before overwriting it. A picture enters a cut once enough of its
// CTUs so far have changed, and stays in it to its end.
`include "alr_assert.svh"

module alr_rc_scene
  import alr_pkg::*;
#(
    parameter int unsigned ActW = 15
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               clear_i,
    input  logic               start_i,
    input  logic               first_i,
    input  logic [CtuIdxW-1:0] ctu_idx_i,
    input  logic               detect_i,
    input  logic [CtuColW-1:0] ctu_cols_i,
    input  logic [CtuRowW-1:0] ctu_rows_i,
    input  logic               act_valid_i,
    input  logic [   ActW-1:0] mean32_i,
    output logic               cut_o
);

  localparam int unsigned TableDepth = 2048;
  localparam int unsigned CountW = CtuIdxW + 1;
  localparam int unsigned CompareW = ActW + 2;
  localparam logic [CompareW-1:0] ChangeMargin = CompareW'(64);

  // Activity table
  logic ram_en;
  logic ram_we;
  logic [CtuIdxW-1:0] ram_addr;
  logic [ActW-1:0] ram_rdata;
  logic [CtuIdxW-1:0] idx_q;

  assign ram_en   = start_i || act_valid_i;
  assign ram_we   = act_valid_i;
  assign ram_addr = start_i ? ctu_idx_i : idx_q;

  alr_ram_sp #(
      .Width(ActW),
      .Depth(TableDepth)
  ) u_table (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (ram_en),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(mean32_i),
      .rdata_o(ram_rdata)
  );

  logic read_q;
  logic [ActW-1:0] prev_q;

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      idx_q <= ctu_idx_i;
    end
    if (read_q) begin
      prev_q <= ram_rdata;
    end
  end

  // Changed CTU
  logic changed;
  logic [CompareW-1:0] current_ext;
  logic [CompareW-1:0] prev_ext;

  assign current_ext = CompareW'(mean32_i);
  assign prev_ext = CompareW'(prev_q);
  assign changed = (current_ext >= (prev_ext << 1) + ChangeMargin) ||
                   (prev_ext >= (current_ext << 1) + ChangeMargin);

  // Picture state and cut flag
  logic active_q;
  logic cut_q;
  logic [CountW-1:0] count_q;
  logic seen_q;
  logic [CtuColW-1:0] cols_q;
  logic [CtuRowW-1:0] rows_q;
  logic cut_reached;
  logic [CountW+1:0] count_x4;
  logic [CountW+1:0] idx_x3;

  assign count_x4 = (CountW + 2)'(count_q) << 2;
  assign idx_x3 = (CountW + 2)'(ctu_idx_i) + ((CountW + 2)'(ctu_idx_i) << 1);
  assign cut_reached = (count_q >= CountW'(2)) && (count_x4 >= idx_x3);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q <= 1'b0;
      active_q <= 1'b0;
      cut_q <= 1'b0;
      count_q <= '0;
      seen_q <= 1'b0;
      cols_q <= '0;
      rows_q <= '0;
    end else if (clear_i) begin
      read_q <= 1'b0;
      active_q <= 1'b0;
      cut_q <= 1'b0;
      count_q <= '0;
      seen_q <= 1'b0;
      cols_q <= '0;
      rows_q <= '0;
    end else begin
      read_q <= start_i;
      if (start_i && first_i) begin
        active_q <= detect_i && seen_q && (cols_q == ctu_cols_i) && (rows_q == ctu_rows_i);
        cut_q <= 1'b0;
        count_q <= '0;
        seen_q <= 1'b1;
        cols_q <= ctu_cols_i;
        rows_q <= ctu_rows_i;
      end else if (start_i) begin
        cut_q <= active_q && (cut_q || cut_reached);
      end
      if (act_valid_i && active_q && changed) begin
        count_q <= count_q + 1'b1;
      end
    end
  end

  assign cut_o = cut_q;

  `ALR_ASSERT(scene_one_access, !(start_i && act_valid_i))
  `ALR_ASSERT(scene_read_before_write, act_valid_i |-> !read_q)

endmodule
