// Sub-block map of one transform block for the residual coder. A first pass
// reads every 4x4 sub-block once and keeps whether it has a non-zero level,
// which gives the last sub-block in scan order and the neighbour flags of the
// coded sub-block flag contexts. While one sub-block is coded, we prefetch
// the levels of the next one that has any.
`include "alr_assert.svh"

module alr_cabac_resid_map
  import alr_pkg::*;
  import alr_cabac_pkg::*;
  import alr_cabac_resid_pkg::*;
(
    input logic               clk_i,
    input logic               rst_ni,
    input logic               clear_i,
    input logic         [1:0] bank_i,
    input resid_state_e       state_i,
    input logic               start_i,
    // The size and position of the block come from the request
    /* verilator lint_off UNUSEDSIGNAL */
    input resid_req_t         req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic         [5:0] sb_i_i,
    input logic               sb_load_i,

    output logic     coef_rd_valid_o,
    output coef_rd_t coef_rd_o,
    input  coef_sb_t coef_rd_data_i,

    // First pass
    output logic       single_sb_o,
    output logic       single_return_o,
    output logic       scan_pipe_busy_o,
    output logic       scan_last_o,
    output logic [5:0] find_last_o,
    output logic       find_any_o,

    // Current sub-block and its neighbours
    output logic [5:0] sb_pos_o,
    output logic       sb_right_o,
    output logic       sb_below_o,
    output logic       sb_coded_o,

    // Prefetched levels of the next sub-block
    output logic     pf_valid_o,
    output coef_sb_t pf_data_o
);
  // Geometry
  logic [1:0] log2_side;
  logic [3:0] side;

  assign log2_side = 2'(req_i.log2_size - 3'd2);
  assign side = 4'd1 << log2_side;

  // First pass
  logic [ 5:0] scan_count_q;
  logic [ 1:0] rd_pipe_valid_q;
  logic [11:0] rd_pipe_pos_q;
  logic [63:0] nz_q;
  logic [ 5:0] num_sb;
  logic [ 2:0] scan_sx;
  logic [ 2:0] scan_sy;

  assign num_sb = 6'((7'd1 << (2 * log2_side)) - 7'd1);
  assign single_sb_o = (log2_side == '0);
  assign single_return_o = (state_i == RFind) && single_sb_o && rd_pipe_valid_q[1];
  assign scan_pipe_busy_o = (rd_pipe_valid_q != '0);
  assign scan_last_o = (scan_count_q == num_sb);
  assign scan_sx = 3'(scan_count_q & 6'(side - 4'd1));
  assign scan_sy = 3'(scan_count_q >> log2_side);

  // Sub-block scan position and neighbours
  logic [2:0] sb_x;
  logic [2:0] sb_y;

  assign sb_pos_o = sb_scan_pos(log2_side, req_i.scan_idx, sb_i_i);
  assign sb_x = sb_pos_o[2:0];
  assign sb_y = sb_pos_o[5:3];
  assign sb_right_o = ({1'b0, sb_x} + 4'd1 < side) ? nz_q[sb_pos_o+6'd1] : 1'b0;
  assign sb_below_o = ({1'b0, sb_y} + 4'd1 < side) ? nz_q[sb_pos_o+6'd8] : 1'b0;
  assign sb_coded_o = nz_q[sb_pos_o];

  // Prefetch of the next sub-block that needs its levels
  logic     [63:0] need_scan_q;
  logic     [ 5:0] next_need;
  logic     [ 1:0] pf_pending_q;
  logic            pf_valid_q;
  coef_sb_t        pf_data_q;
  logic            pf_issue;
  logic     [ 5:0] pf_pos;
  logic            pf_issue_q;
  logic     [ 2:0] pf_x_q;
  logic     [ 2:0] pf_y_q;

  always_comb begin
    next_need = '0;
    for (int i = 0; i < 64; i++) begin
      if ((6'(i) < sb_i_i) && need_scan_q[i]) next_need = 6'(i);
    end
  end

  assign pf_pos = sb_scan_pos(log2_side, req_i.scan_idx, next_need);

  // Last sub-block in scan order
  logic [63:0] find_need;

  always_comb begin
    find_last_o = '0;
    find_any_o  = 1'b0;
    find_need   = '0;
    for (int i = 0; i < 64; i++) begin
      if ((6'(i) <= num_sb) && nz_q[sb_scan_pos(log2_side, req_i.scan_idx, 6'(i))]) begin
        find_last_o  = 6'(i);
        find_any_o   = 1'b1;
        find_need[i] = 1'b1;
      end
    end
  end

  // Coefficient reads
  always_comb begin
    coef_rd_valid_o = 1'b0;
    coef_rd_o = '0;
    coef_rd_o.bank = bank_i;
    coef_rd_o.comp = req_i.comp;
    case (state_i)
      RScan: begin
        coef_rd_valid_o = 1'b1;
        coef_rd_o.sb_x  = req_i.x[4:2] + scan_sx;
        coef_rd_o.sb_y  = req_i.y[4:2] + scan_sy;
      end
      // The last sub-block is read from registers, to keep the search off the port
      RLastWait: begin
        coef_rd_valid_o = 1'b1;
        coef_rd_o.sb_x  = req_i.x[4:2] + sb_x;
        coef_rd_o.sb_y  = req_i.y[4:2] + sb_y;
      end
      default: begin
        coef_rd_valid_o = pf_issue_q;
        coef_rd_o.sb_x  = pf_x_q;
        coef_rd_o.sb_y  = pf_y_q;
      end
    endcase
  end

  // A sub-block's levels are loaded when the state starts it, and the read
  // for the next one goes out a cycle later from registers, to keep the
  // priority search off the read port
  assign pf_issue = ((state_i == RLastLoad) || sb_load_i) && (sb_i_i != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_count_q <= '0;
      rd_pipe_valid_q <= '0;
      rd_pipe_pos_q <= '0;
      nz_q <= '0;
      need_scan_q <= '0;
      pf_pending_q <= '0;
      pf_valid_q <= 1'b0;
      pf_data_q <= '0;
      pf_issue_q <= 1'b0;
      pf_x_q <= '0;
      pf_y_q <= '0;
    end else if (clear_i) begin
      pf_pending_q <= '0;
      pf_valid_q <= 1'b0;
      pf_issue_q <= 1'b0;
      rd_pipe_valid_q <= '0;
    end else begin
      // First-pass read returns
      rd_pipe_valid_q <= {rd_pipe_valid_q[0], (state_i == RScan)};
      rd_pipe_pos_q   <= {rd_pipe_pos_q[5:0], scan_sy, scan_sx};
      if (rd_pipe_valid_q[1]) begin
        nz_q[rd_pipe_pos_q[11:6]] <= (coef_rd_data_i != '0);
      end

      // Prefetched levels
      pf_issue_q <= pf_issue;
      pf_x_q <= req_i.x[4:2] + pf_pos[2:0];
      pf_y_q <= req_i.y[4:2] + pf_pos[5:3];
      pf_pending_q <= {pf_pending_q[0], pf_issue_q};
      if (pf_pending_q[1]) begin
        pf_valid_q <= 1'b1;
        pf_data_q  <= coef_rd_data_i;
      end else if (sb_load_i) begin
        pf_valid_q <= 1'b0;
      end

      case (state_i)
        RIdle: begin
          if (start_i) begin
            scan_count_q <= '0;
            nz_q <= '0;
          end
        end
        RScan: begin
          scan_count_q <= scan_count_q + 6'd1;
        end
        RFind: begin
          if (single_return_o) begin
            need_scan_q <= 64'd1;
          end else if (!single_sb_o && !rd_pipe_valid_q[0] && !rd_pipe_valid_q[1]) begin
            need_scan_q <= find_need | 64'd1;
          end
        end
        default: ;
      endcase
    end
  end

  assign pf_valid_o = pf_valid_q;
  assign pf_data_o  = pf_data_q;

  `ALR_ASSERT(resid_prefetch_order, sb_load_i |-> !pf_pending_q[1] && !pf_issue_q)

endmodule
