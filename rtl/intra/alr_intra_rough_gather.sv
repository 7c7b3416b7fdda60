// Neighbours of one row of PUs of one size, with HEVC substitution
module alr_intra_rough_gather
  import alr_pkg::*;
  import alr_intra_rough_pkg::*;
#(
    parameter int unsigned Log2Size = 2
) (
    input  logic [NumNbrRowSlots-1:0][CtuSize-1:0][PixW-1:0] rows_i,
    input  logic [ NumNbrColumns-1:0][CtuSize-1:0][PixW-1:0] columns_i,
    input  logic [   SrcAboveLen-1:0][   PixW-1:0]           above_i,
    input  logic [       CtuSize-1:0][   PixW-1:0]           left_i,
    input  logic                                             left_avail_i,
    input  logic                                             top_avail_i,
    input  logic [               6:0]                        width_left_i,
    input  logic [          PixW-1:0]                        default_i,
    input  logic [         StepW-1:0]                        step_i,
    output logic [        TopLen-1:0][   PixW-1:0]           top_o,
    output logic [         Lanes-1:0][   PixW-1:0]           left_o,
    output logic [      MaxSlots-1:0][   PixW-1:0]           below_o,
    output logic [      MaxSlots-1:0][   PixW-1:0]           corner_o
);

  localparam int unsigned N = 1 << Log2Size;
  localparam int unsigned Slots = CtuSize / N;

  // Slot j holds top[2N*j + i], left[N*j + i], below[j] and corner[j]
  always_comb begin
    int px, py, bound, count_tr;
    logic [4:0] row_above, column;
    logic [2:0] row_index;
    logic avail_left, avail_top, none;
    logic [2*N-1:0][PixW-1:0] top_raw;
    logic [  N-1:0][PixW-1:0] left_raw;
    logic [PixW-1:0] corner_raw, last_tr;
    top_o = '0;
    left_o = '0;
    below_o = '0;
    corner_o = '0;
    px = 0;
    bound = 0;
    count_tr = 0;
    column = '0;
    avail_left = 1'b0;
    none = 1'b0;
    top_raw = '0;
    left_raw = '0;
    corner_raw = '0;
    last_tr = '0;
    py = (int'(step_i) >> Log2Size) * N;
    row_above = (py > 0) ? 5'(py - 1) : 5'd0;
    row_index = 3'(row_above >> 2);
    avail_top = (py > 0) || top_avail_i;
    for (int j = 0; j < Slots; j++) begin
      px = j * N;
      for (int i = 0; i < 2 * N; i++) begin
        if (py == 0) begin
          top_raw[i] = above_i[px+i+1];
        end else if (px + i < CtuSize) begin
          column = 5'(px + i);
          top_raw[i] = rows_i[row_index][column];
        end else begin
          top_raw[i] = '0;
        end
      end
      for (int i = 0; i < N; i++) begin
        left_raw[i] = (px == 0) ? left_i[py+i] : columns_i[(px>>2)-1][py+i];
      end
      if (py == 0) begin
        corner_raw = above_i[px];
      end else if (px == 0) begin
        corner_raw = left_i[row_above];
      end else begin
        corner_raw = rows_i[row_index][px-1];
      end
      avail_left = (px > 0) || left_avail_i;
      none = !avail_left && !avail_top;

      // Top-right samples available from the left, up to the CTU or picture edge
      bound = (py == 0) ? N : CtuSize - px - N;
      if (int'(width_left_i) - px - N < bound) begin
        bound = int'(width_left_i) - px - N;
      end
      count_tr = !avail_top ? 0 : (bound < 0) ? 0 : (bound > N) ? N : bound;

      for (int i = 0; i < N; i++) begin
        left_o[j*N+i]  = none ? default_i : avail_left ? left_raw[i] : top_raw[0];
        top_o[j*2*N+i] = none ? default_i : avail_top ? top_raw[i] : left_raw[0];
      end
      below_o[j] = none ? default_i : avail_left ? left_raw[N-1] : top_raw[0];
      corner_o[j] = none ? default_i : (avail_left && avail_top) ? corner_raw :
                    avail_left ? left_raw[0] : top_raw[0];
      last_tr = none ? default_i : !avail_top ? left_raw[0] : top_raw[N-1];
      for (int i = 0; i < N; i++) begin
        if (count_tr == i + 1) begin
          last_tr = top_raw[N+i];
        end
      end
      for (int i = 0; i < N; i++) begin
        top_o[j*2*N+N+i] = (i < count_tr) ? top_raw[N+i] : last_tr;
      end
    end
  end

endmodule
