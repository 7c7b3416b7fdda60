// Levels of one 4x4 sub-block in scan order with the last position they
// give, and the contexts of the last-position prefix and the significance
// flags of the residual coder.
module alr_cabac_resid_ctx
  import alr_pkg::*;
  import alr_cabac_pkg::*;
(
    // The position of the block comes with the request but is not used here
    /* verilator lint_off UNUSEDSIGNAL */
    input resid_req_t       req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input coef_sb_t         data_i,
    input logic             single_sb_i,
    input logic       [5:0] sb_pos_i,
    input logic             sb_right_i,
    input logic             sb_below_i,

    // Levels in scan order
    output logic [15:0]       load_sig_o,
    output logic [15:0][15:0] load_abs_o,
    output logic [15:0]       load_sign_o,
    output logic [ 3:0]       load_last_o,
    output logic [ 4:0]       load_last_x_o,
    output logic [ 4:0]       load_last_y_o,

    // Last position prefix
    input  logic [4:0] last_x_i,
    input  logic [4:0] last_y_i,
    output logic [3:0] last_group_x_o,
    output logic [3:0] last_group_y_o,
    output logic [3:0] prefix_max_o,
    output logic [4:0] last_ctx_offset_o,
    output logic [1:0] last_ctx_shift_o,

    // Significance flag at scan position n of the sub-block
    input  logic [3:0] sig_n_i,
    output logic [5:0] sig_ctx_o
);
  logic       chroma;
  logic [2:0] sb_x;
  logic [2:0] sb_y;

  assign chroma = (req_i.comp != CompY);
  assign sb_x   = sb_pos_i[2:0];
  assign sb_y   = sb_pos_i[5:3];

  always_comb begin
    load_last_o = '0;
    for (int n = 0; n < 16; n++) begin
      logic signed [CoefW-1:0] level;
      level = signed'(data_i[scan4_pos(req_i.scan_idx, 4'(n))]);
      load_sig_o[n] = (level != '0);
      load_sign_o[n] = level[CoefW-1];
      load_abs_o[n] = level[CoefW-1] ? 16'(-level) : 16'(level);
      if (level != '0) begin
        load_last_o = 4'(n);
      end
    end
  end

  // Last position
  logic [3:0] load_pos4;
  logic [2:0] load_sb_x;
  logic [2:0] load_sb_y;

  function automatic logic [3:0] last_group(input logic [4:0] pos);
    logic [2:0] msb;
    msb = '0;
    for (int b = 0; b < 5; b++) begin
      if (pos[b]) msb = 3'(b);
    end
    if (pos < 5'd4) return 4'(pos);
    return {msb, 1'b0} + 4'((pos >> (msb - 3'd1)) & 5'd1);
  endfunction

  // The vertical scan codes the last position with x and y swapped
  assign load_pos4 = scan4_pos(req_i.scan_idx, load_last_o);
  assign load_sb_x = single_sb_i ? '0 : sb_x;
  assign load_sb_y = single_sb_i ? '0 : sb_y;
  assign load_last_x_o = (req_i.scan_idx == 2'd2) ? {load_sb_y, load_pos4[3:2]} :
                                                    {load_sb_x, load_pos4[1:0]};
  assign load_last_y_o = (req_i.scan_idx == 2'd2) ? {load_sb_x, load_pos4[1:0]} :
                                                    {load_sb_y, load_pos4[3:2]};

  assign last_group_x_o = last_group(last_x_i);
  assign last_group_y_o = last_group(last_y_i);
  assign prefix_max_o = {req_i.log2_size, 1'b0} - 4'd1;

  always_comb begin
    if (chroma) begin
      last_ctx_offset_o = 5'd15;
      last_ctx_shift_o  = 2'(req_i.log2_size - 3'd2);
    end else begin
      case (req_i.log2_size)
        3'd2: last_ctx_offset_o = 5'd0;
        3'd3: last_ctx_offset_o = 5'd3;
        3'd4: last_ctx_offset_o = 5'd6;
        default: last_ctx_offset_o = 5'd10;
      endcase
      last_ctx_shift_o = (req_i.log2_size == 3'd2) ? 2'd0 : 2'd1;
    end
  end

  // Significance context
  logic [3:0] sig_pos4;
  logic [4:0] sig_xc;
  logic [4:0] sig_yc;

  assign sig_pos4 = scan4_pos(req_i.scan_idx, sig_n_i);
  assign sig_xc   = {sb_x, sig_pos4[1:0]};
  assign sig_yc   = {sb_y, sig_pos4[3:2]};

  always_comb begin
    logic [1:0] xp;
    logic [1:0] yp;
    logic [5:0] sig_base;
    xp = sig_pos4[1:0];
    yp = sig_pos4[3:2];
    if (req_i.log2_size == 3'd2) begin
      sig_ctx_o = 6'(SigCtx4x4[sig_pos4]);
    end else if ((sig_xc == '0) && (sig_yc == '0)) begin
      sig_ctx_o = '0;
    end else begin
      case ({
        sb_below_i, sb_right_i
      })
        2'b00: begin
          sig_base = (xp == 2'd0 && yp == 2'd0) ? 6'd2 :
                     ({1'b0, xp} + {1'b0, yp} < 3'd3) ? 6'd1 : 6'd0;
        end
        2'b01:   sig_base = (yp == 2'd0) ? 6'd2 : (yp == 2'd1) ? 6'd1 : 6'd0;
        2'b10:   sig_base = (xp == 2'd0) ? 6'd2 : (xp == 2'd1) ? 6'd1 : 6'd0;
        default: sig_base = 6'd2;
      endcase
      if (!chroma) begin
        if (sb_pos_i != '0) sig_base = sig_base + 6'd3;
        if (req_i.log2_size == 3'd3) begin
          sig_ctx_o = sig_base + ((req_i.scan_idx == 2'd0) ? 6'd9 : 6'd15);
        end else begin
          sig_ctx_o = sig_base + 6'd21;
        end
      end else begin
        sig_ctx_o = sig_base + ((req_i.log2_size == 3'd3) ? 6'd9 : 6'd12);
      end
    end
  end

endmodule
