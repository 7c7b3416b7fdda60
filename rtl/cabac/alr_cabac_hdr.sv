// Parameter sets and slice segment headers. A step counter walks one fixed
// list of header fields (VPS, SPS, PPS, slice segment header) and skips the
// fields that the picture does not carry. Fields are packed MSB first into
// a bit accumulator, which hands out one byte a cycle.
`include "alr_assert.svh"

module alr_cabac_hdr
  import alr_pkg::*;
  import alr_cabac_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input logic       clear_i,
    // Only some fields of this shared record are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input frame_cfg_t cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */

    input  logic               start_i,
    input  logic               param_sets_i,
    input  logic               au_first_i,
    input  logic [CtuRowW-1:0] row_i,
    output logic               busy_o,
    output logic               done_o,
    output logic [       15:0] bytes_o,

    output logic      byte_valid_o,
    input  logic      byte_ready_i,
    output nal_byte_t byte_o
);

  localparam int unsigned StepW = 8;
  localparam int unsigned StepSlice = 111;
  localparam int unsigned StepLast = 128;
  localparam int unsigned AccW = 40;

  typedef enum logic [1:0] {
    FieldU,
    FieldUe,
    FieldSe,
    FieldAlign
  } field_kind_e;

  typedef struct packed {
    logic        present;
    field_kind_e kind;
    logic [31:0] value;
    logic [5:0]  len;
    logic        no_ep;
    logic        nal_start;
    logic        nal_last;
    logic        to_cabac;
  } field_t;

  typedef enum logic [1:0] {
    HdrIdle,
    HdrPrep,
    HdrRun,
    HdrDrain
  } hdr_state_e;

  hdr_state_e                state_q;
  logic        [  StepW-1:0] step_q;
  logic                      au_first_q;
  logic        [CtuRowW-1:0] row_q;
  logic        [       11:0] pic_ctbs_q;
  logic        [       11:0] address_q;
  logic        [        3:0] address_bits;
  logic        [        3:0] address_bits_q;
  logic        [   AccW-1:0] acc_q;
  logic        [        5:0] acc_count_q;
  logic                      flag_no_ep_q;
  logic                      flag_au_first_q;
  logic                      flag_end_q;
  logic                      flag_to_cabac_q;
  logic        [       15:0] bytes_q;

  // Picture facts
  logic                      main10;
  logic                      is_p;
  logic                      row0;
  logic                      conf_flag;
  logic        [       15:0] nal_header;
  logic signed [        7:0] qp_delta;

  assign main10 = (cfg_i.fmt == FmtP010);
  assign is_p = (cfg_i.slice_type == SliceP);
  assign row0 = (row_q == '0);
  assign conf_flag = (cfg_i.conf_right != '0) || (cfg_i.conf_bottom != '0);
  assign nal_header = cfg_i.idr ? 16'h2601 : 16'h0201;
  assign qp_delta = 8'(cfg_i.init_qp) - 8'sd26;

  // Ceil(Log2(PicSizeInCtbsY))
  always_comb begin
    address_bits = '0;
    for (int b = 0; b < 12; b++) begin
      if (((pic_ctbs_q - 12'd1) >> b) != '0) begin
        address_bits = 4'(b + 1);
      end
    end
  end

  // Field list
  // Field lengths are at most 32
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic field_t fu(input logic [31:0] value, input int unsigned len);
    /* verilator lint_on UNUSEDSIGNAL */
    field_t f;
    f = '0;
    f.present = 1'b1;
    f.kind = FieldU;
    f.value = value;
    f.len = 6'(len);
    return f;
  endfunction

  function automatic field_t fue(input logic [31:0] value);
    field_t f;
    f = '0;
    f.present = 1'b1;
    f.kind = FieldUe;
    f.value = value;
    return f;
  endfunction

  function automatic field_t fse(input logic signed [7:0] value);
    field_t f;
    f = '0;
    f.present = 1'b1;
    f.kind = FieldSe;
    f.value = 32'(value);
    return f;
  endfunction

  function automatic field_t fstart();
    field_t f;
    f = fu(32'h0000_0001, 32);
    f.no_ep = 1'b1;
    f.nal_start = 1'b1;
    return f;
  endfunction

  function automatic field_t fnal(input logic [15:0] value);
    field_t f;
    f = fu({16'd0, value}, 16);
    f.no_ep = 1'b1;
    return f;
  endfunction

  function automatic field_t falign(input logic to_cabac);
    field_t f;
    f = '0;
    f.present = 1'b1;
    f.kind = FieldAlign;
    f.nal_last = !to_cabac;
    f.to_cabac = to_cabac;
    return f;
  endfunction

  // profile_tier_level, eight fields from offset 0
  function automatic field_t fptl(input int unsigned index, input logic is_main10);
    case (index)
      0: return fu(0, 2);
      1: return fu(0, 1);
      2: return fu(is_main10 ? 32'd2 : 32'd1, 5);
      3: return fu(is_main10 ? 32'h2000_0000 : 32'h6000_0000, 32);
      4: return fu(32'b1001, 4);
      5: return fu(0, 22);
      6: return fu(0, 22);
      default: return fu(123, 8);
    endcase
  endfunction

  field_t field;

  always_comb begin
    field = '0;
    case (step_q)
      // VPS
      8'd0: field = fstart();
      8'd1: field = fnal(16'h4001);
      8'd2: field = fu(0, 4);
      8'd3: field = fu(3, 2);
      8'd4: field = fu(0, 6);
      8'd5: field = fu(0, 3);
      8'd6: field = fu(1, 1);
      8'd7: field = fu(32'hFFFF, 16);
      8'd8, 8'd9, 8'd10, 8'd11, 8'd12, 8'd13, 8'd14, 8'd15:
      field = fptl(32'(step_q - 8'd8), main10);
      8'd16: field = fu(1, 1);
      8'd17: field = fue(1);
      8'd18: field = fue(0);
      8'd19: field = fue(0);
      8'd20: field = fu(0, 6);
      8'd21: field = fue(0);
      8'd22: field = fu(0, 1);
      8'd23: field = fu(0, 1);
      8'd24: field = falign(1'b0);
      // SPS
      8'd25: field = fstart();
      8'd26: field = fnal(16'h4201);
      8'd27: field = fu(0, 4);
      8'd28: field = fu(0, 3);
      8'd29: field = fu(1, 1);
      8'd30, 8'd31, 8'd32, 8'd33, 8'd34, 8'd35, 8'd36, 8'd37:
      field = fptl(32'(step_q - 8'd30), main10);
      8'd38: field = fue(0);
      8'd39: field = fue(1);
      8'd40: field = fue(32'(cfg_i.width));
      8'd41: field = fue(32'(cfg_i.height));
      8'd42: field = fu(32'(conf_flag), 1);
      8'd43: begin
        field = fue(0);
        field.present = conf_flag;
      end
      8'd44: begin
        field = fue(32'(cfg_i.conf_right[7:1]));
        field.present = conf_flag;
      end
      8'd45: begin
        field = fue(0);
        field.present = conf_flag;
      end
      8'd46: begin
        field = fue(32'(cfg_i.conf_bottom[7:1]));
        field.present = conf_flag;
      end
      8'd47, 8'd48: field = fue(main10 ? 32'd2 : 32'd0);
      8'd49: field = fue(12);
      8'd50: field = fu(1, 1);
      8'd51: field = fue(1);
      8'd52: field = fue(0);
      8'd53: field = fue(0);
      8'd54: field = fue(0);
      8'd55: field = fue(2);
      8'd56: field = fue(0);
      8'd57: field = fue(3);
      8'd58: field = fue(0);
      8'd59: field = fue(0);
      8'd60: field = fu(0, 1);
      8'd61: field = fu(32'(cfg_i.amp_en), 1);
      8'd62: field = fu(32'(cfg_i.sao_en), 1);
      8'd63: field = fu(0, 1);
      8'd64: field = fue(1);
      8'd65: field = fue(1);
      8'd66: field = fue(0);
      8'd67: field = fue(0);
      8'd68: field = fu(1, 1);
      8'd69: field = fu(0, 1);
      8'd70: field = fu(32'(cfg_i.tmvp_en), 1);
      8'd71: field = fu(1, 1);
      8'd72: field = fu(0, 1);
      8'd73: field = fu(0, 1);
      8'd74: field = falign(1'b0);
      // PPS
      8'd75: field = fstart();
      8'd76: field = fnal(16'h4401);
      8'd77: field = fue(0);
      8'd78: field = fue(0);
      8'd79: field = fu(1, 1);
      8'd80: field = fu(0, 1);
      8'd81: field = fu(0, 3);
      8'd82: field = fu(0, 1);
      8'd83: field = fu(0, 1);
      8'd84: field = fue(0);
      8'd85: field = fue(0);
      8'd86: field = fse(0);
      8'd87: field = fu(0, 1);
      8'd88: field = fu(0, 1);
      8'd89: field = fu(1, 1);
      8'd90: field = fue(32'(cfg_i.qg_depth));
      8'd91: field = fse(0);
      8'd92: field = fse(0);
      8'd93, 8'd94, 8'd95, 8'd96, 8'd97, 8'd98: field = fu(0, 1);
      8'd99: field = fu(1, 1);
      8'd100: field = fu(1, 1);
      8'd101: field = fu(0, 1);
      8'd102: field = fu(32'(!cfg_i.dbk_en), 1);
      8'd103, 8'd104: begin
        field = fse(0);
        field.present = cfg_i.dbk_en;
      end
      8'd105: field = fu(0, 1);
      8'd106: field = fu(0, 1);
      8'd107: field = fue(0);
      8'd108: field = fu(0, 1);
      8'd109: field = fu(0, 1);
      8'd110: field = falign(1'b0);
      // Slice segment header
      8'd111: field = fstart();
      8'd112: field = fnal(nal_header);
      8'd113: field = fu(32'(row0), 1);
      8'd114: begin
        field = fu(0, 1);
        field.present = cfg_i.idr;
      end
      8'd115: field = fue(0);
      8'd116: begin
        field = fu(1, 1);
        field.present = !row0;
      end
      8'd117: begin
        field = fu(32'(address_q), 32'(address_bits_q));
        field.present = !row0 && (address_bits_q != '0);
      end
      8'd118: begin
        field = fue(32'(cfg_i.slice_type));
        field.present = row0;
      end
      8'd119: begin
        field = fu(32'(cfg_i.poc), 16);
        field.present = row0 && !cfg_i.idr;
      end
      8'd120: begin
        field = fu(1, 1);
        field.present = row0 && !cfg_i.idr;
      end
      8'd121: begin
        field = fu(1, 1);
        field.present = row0 && !cfg_i.idr && cfg_i.tmvp_en;
      end
      8'd122, 8'd123: begin
        field = fu(1, 1);
        field.present = row0 && cfg_i.sao_en;
      end
      8'd124: begin
        field = fu(0, 1);
        field.present = row0 && is_p;
      end
      8'd125: begin
        field = fue(0);
        field.present = row0 && is_p;
      end
      8'd126: begin
        field = fse(qp_delta);
        field.present = row0;
      end
      8'd127: begin
        field = fu(1, 1);
        field.present = row0 && (cfg_i.sao_en || cfg_i.dbk_en);
      end
      8'd128: field = falign(1'b1);
      default: field = '0;
    endcase
  end

  // Codeword of the current field
  logic [32:0] code_value;
  logic [ 5:0] code_len;
  logic [32:0] ue_arg;
  logic [ 4:0] ue_msb;

  always_comb begin
    ue_arg = 33'(field.value) + 33'd1;
    if (field.kind == FieldSe) begin
      ue_arg = field.value[31] ? 33'(-signed'(field.value)) * 2 + 33'd1 :
               (field.value == '0) ? 33'd1 : 33'(field.value) * 2;
    end
    ue_msb = '0;
    for (int b = 0; b < 32; b++) begin
      if (ue_arg[b]) begin
        ue_msb = 5'(b);
      end
    end
    case (field.kind)
      FieldUe, FieldSe: begin
        code_value = ue_arg;
        code_len   = {ue_msb, 1'b1};
      end
      FieldAlign: begin
        code_len   = 6'd8 - acc_count_q;
        code_value = 33'(1) << (code_len - 6'd1);
      end
      default: begin
        code_value = {1'b0, field.value};
        code_len   = field.len;
      end
    endcase
  end

  // Accumulator
  logic insert;
  logic drain;
  logic last_step;

  assign last_step = (step_q == StepW'(StepLast));
  assign drain = (state_q != HdrIdle) && (acc_count_q >= 6'd8) && byte_ready_i;
  assign insert = (state_q == HdrRun) && (acc_count_q < 6'd8) && field.present;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= HdrIdle;
      step_q <= '0;
      au_first_q <= 1'b0;
      row_q <= '0;
      pic_ctbs_q <= '0;
      address_q <= '0;
      address_bits_q <= '0;
      acc_q <= '0;
      acc_count_q <= '0;
      flag_no_ep_q <= 1'b0;
      flag_au_first_q <= 1'b0;
      flag_end_q <= 1'b0;
      flag_to_cabac_q <= 1'b0;
      bytes_q <= '0;
    end else if (clear_i) begin
      state_q <= HdrIdle;
      acc_q <= '0;
      acc_count_q <= '0;
      flag_au_first_q <= 1'b0;
    end else begin
      case (state_q)
        HdrIdle: begin
          if (start_i) begin
            state_q <= HdrPrep;
            step_q <= param_sets_i ? '0 : StepW'(StepSlice);
            au_first_q <= au_first_i;
            row_q <= row_i;
            pic_ctbs_q <= 12'(cfg_i.ctu_cols * cfg_i.ctu_rows);
            address_q <= 12'(cfg_i.ctu_cols * row_i);
            bytes_q <= '0;
          end
        end
        HdrPrep: begin
          address_bits_q <= address_bits;
          state_q <= HdrRun;
        end
        HdrRun: begin
          if (acc_count_q < 6'd8) begin
            step_q <= step_q + StepW'(1);
            if (last_step) begin
              state_q <= HdrDrain;
            end
          end
        end
        HdrDrain: begin
          if (acc_count_q == '0) begin
            state_q <= HdrIdle;
          end
        end
        default: state_q <= HdrIdle;
      endcase

      if (drain) begin
        acc_q <= acc_q << 8;
        acc_count_q <= acc_count_q - 6'd8;
        flag_au_first_q <= 1'b0;
        bytes_q <= bytes_q + 16'd1;
      end else if (insert) begin
        acc_q <= acc_q | AccW'(64'(code_value) << (7'(AccW) - 7'(acc_count_q) - 7'(code_len)));
        acc_count_q <= acc_count_q + code_len;
        flag_no_ep_q <= field.no_ep;
        flag_end_q <= field.nal_last;
        flag_to_cabac_q <= field.to_cabac;
        if (field.nal_start && au_first_q) begin
          flag_au_first_q <= 1'b1;
          au_first_q <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    byte_o = '0;
    byte_o.value = acc_q[AccW-1-:8];
    byte_o.no_ep = flag_no_ep_q;
    byte_o.au_first = flag_au_first_q;
    byte_o.nal_last = flag_end_q && (acc_count_q == 6'd8);
    byte_o.to_cabac = flag_to_cabac_q && (acc_count_q == 6'd8);
  end

  assign byte_valid_o = (state_q != HdrIdle) && (acc_count_q >= 6'd8);
  assign busy_o = (state_q != HdrIdle);
  assign done_o = (state_q == HdrDrain) && (acc_count_q == '0);
  assign bytes_o = bytes_q;

  `ALR_ASSERT(hdr_acc_bound, acc_count_q <= 6'(AccW))
  `ALR_ASSERT(hdr_acc_tail_zero, (acc_q & ({AccW{1'b1}} >> acc_count_q)) == '0)
  `ALR_ASSERT(hdr_no_start_while_busy, start_i |-> state_q == HdrIdle)
  `ALR_ASSERT(hdr_align_at_end, done_o |-> !flag_no_ep_q)
  `ALR_ASSERT_HANDSHAKE(hdr_byte, byte_valid_o, byte_ready_i, byte_o, clk_i, rst_ni, clear_i)

endmodule
