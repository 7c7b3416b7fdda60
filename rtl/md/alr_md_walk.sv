// CU list of a CTU in z-order from the split fixed in S1, with crossing
// nodes forced to split and outside nodes dropped
`include "alr_assert.svh"

module alr_md_walk
  import alr_pkg::*;
  import alr_md_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          start_i,
    input  logic                          intra_only_i,
    input  logic       [     PicDimW-1:0] pic_x_i,
    input  logic       [     PicDimW-1:0] pic_y_i,
    input  logic       [     PicDimW-1:0] width_i,
    input  logic       [     PicDimW-1:0] height_i,
    input  logic                          ime_split32_i,
    input  logic       [             3:0] ime_split16_i,
    input  part_mode_e [  NumCuNodes-1:0] ime_part_i,
    input  logic                          intra_split32_i,
    input  logic       [             3:0] intra_split16_i,
    input  logic       [            15:0] intra_nxn_i,
    output cu_desc_t   [MaxCusPerCtu-1:0] cu_o,
    output logic       [             4:0] num_cu_o,
    output logic                          split32_o,
    output logic       [             3:0] split16_o
);

  function automatic logic outside(input logic [PicDimW-1:0] px, input logic [PicDimW-1:0] py,
                                   input logic [4:0] x, input logic [4:0] y);
    return ((px + PicDimW'(x)) >= width_i) || ((py + PicDimW'(y)) >= height_i);
  endfunction

  function automatic logic crossing(input logic [PicDimW-1:0] px, input logic [PicDimW-1:0] py,
                                    input logic [4:0] x, input logic [4:0] y,
                                    input logic [5:0] size);
    return ((px + PicDimW'(x) + PicDimW'(size)) > width_i) ||
        ((py + PicDimW'(y) + PicDimW'(size)) > height_i);
  endfunction

  cu_desc_t [MaxCusPerCtu-1:0] cu_d;
  logic     [             4:0] num_d;
  logic                        split32_d;
  logic     [             3:0] split16_d;

  always_comb begin
    logic       s32;
    logic [3:0] s16;
    logic [4:0] x16;
    logic [4:0] y16;
    logic [4:0] x8;
    logic [4:0] y8;
    x16 = '0;
    y16 = '0;
    x8 = '0;
    y8 = '0;
    cu_d = '0;
    num_d = '0;
    s32 = intra_only_i ? intra_split32_i : ime_split32_i;
    s16 = intra_only_i ? intra_split16_i : ime_split16_i;
    split32_d = s32 || crossing(pic_x_i, pic_y_i, 5'd0, 5'd0, 6'd32);
    split16_d = '0;
    if (!split32_d) begin
      cu_d[0] = '{
          node: 5'd0,
          x: 5'd0,
          y: 5'd0,
          log2_size: 3'd5,
          part: intra_only_i ? Part2Nx2N : ime_part_i[0],
          intra_only: intra_only_i,
          nxn: 1'b0
      };
      num_d = 5'd1;
    end else begin
      for (int i = 0; i < 4; i++) begin
        x16 = 5'(16 * (i % 2));
        y16 = 5'(16 * (i / 2));
        if (!outside(pic_x_i, pic_y_i, x16, y16)) begin
          split16_d[i] = s16[i] || crossing(pic_x_i, pic_y_i, x16, y16, 6'd16);
          if (!split16_d[i]) begin
            cu_d[num_d[3:0]] = '{
                node: 5'(1 + i),
                x: x16,
                y: y16,
                log2_size: 3'd4,
                part: intra_only_i ? Part2Nx2N : ime_part_i[1+i],
                intra_only: intra_only_i,
                nxn: 1'b0
            };
            num_d = num_d + 5'd1;
          end else begin
            for (int j = 0; j < 4; j++) begin
              x8 = x16 + 5'(8 * (j % 2));
              y8 = y16 + 5'(8 * (j / 2));
              if (!outside(pic_x_i, pic_y_i, x8, y8)) begin
                cu_d[num_d[3:0]] = '{
                    node: 5'(5 + 4 * i + j),
                    x: x8,
                    y: y8,
                    log2_size: 3'd3,
                    part:
                    intra_only_i
                    ?
                    (intra_nxn_i[4*i+j] ? PartNxN : Part2Nx2N)
                    :
                    ime_part_i[5+4*i+j],
                    intra_only: intra_only_i,
                    nxn: intra_only_i && intra_nxn_i[4*i+j]
                };
                num_d = num_d + 5'd1;
              end
            end
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      num_cu_o <= '0;
      split32_o <= 1'b0;
      split16_o <= '0;
      cu_o <= '0;
    end else if (start_i) begin
      num_cu_o <= num_d;
      split32_o <= split32_d;
      split16_o <= split16_d;
      cu_o <= cu_d;
    end
  end

  `ALR_ASSERT(walk_cu_count, num_cu_o <= 5'(MaxCusPerCtu))

endmodule
