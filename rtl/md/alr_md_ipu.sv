// Intra PUs of the S2 sequencer. We derive the MPM list of each intra PU,
// start the candidate refinement on its rough candidates, keep the mode it
// returns with its MPM coding, and drive the intra prediction engine, its
// neighbour fetch and the copy of a kept candidate prediction into the store.
`include "alr_assert.svh"

module alr_md_ipu
  import alr_pkg::*;
  import alr_md_pkg::*;
(
    input logic             clk_i,
    input logic             rst_ni,
    input logic             clear_i,
    input md_state_e        state_i,
    input intra_res_t       intra_i,
    input cu_desc_t         cu_i,
    input logic       [1:0] ipu_i,
    input logic       [1:0] fin_comp_i,
    input logic             ip_batch_i,
    input logic       [2:0] intra_pu_log2_i,
    input logic       [2:0] chroma_tu_log2_i,
    input logic             one_cand_i,
    input logic             force_dc_i,
    input logic             no_intra_check_i,
    input logic       [5:0] luma_rows_i,
    input logic             store_free_i,

    // MPM neighbours
    output logic [4:0] ip_x_o,
    output logic [4:0] ip_y_o,
    input  logic [5:0] mode_a_i,
    input  logic [5:0] mode_b_i,

    // Candidate refinement
    output logic            cand_start_o,
    output logic [2:0][5:0] cand_modes_o,
    output logic [2:0][5:0] cand_mpm_o,
    output logic [2:0]      cand_log2_o,
    input  logic            cand_done_i,
    input  logic [5:0]      cand_best_i,
    output logic            cand_rows_ok_o,
    output logic            cand_taken_o,

    // Intra prediction engine and its neighbours
    output logic             ipred_cmd_valid_o,
    input  logic             ipred_cmd_ready_i,
    output comp_e            ipred_comp_o,
    output logic       [2:0] ipred_log2_o,
    output logic       [5:0] ipred_mode_o,
    output logic             ip_push_o,
    output blk_place_t       ip_place_o,
    output comp_e            nb_comp_o,
    output logic       [4:0] nb_x_o,
    output logic       [4:0] nb_y_o,
    output logic       [2:0] nb_log2_o,

    // Copy of a kept candidate prediction into the store
    output logic             luma_copy_o,
    output logic             copy_end_o,
    output logic             copy_valid_o,
    output blk_place_t       copy_place_o,
    output logic       [4:0] copy_beat_o,

    // Modes and their coding
    output logic                  mode_rate_valid_o,
    output logic [RateW-1:0]      mode_rate_o,
    output logic [      3:0][5:0] best_mode_o,
    output logic [      3:0]      prev_flag_o,
    output logic [      3:0][1:0] mpm_idx_o,
    output logic [      3:0][4:0] rem_o
);
  logic [2:0][5:0] mpm_q;
  logic [3:0][5:0] best_mode_q;
  logic [2:0][5:0] intra_cands;

  // Intra candidates of the PU being refined
  always_comb begin
    logic [3:0] i8;
    i8 = 4'(cu_i.node - 5'd5);
    intra_cands = '0;
    unique case (intra_pu_log2_i)
      3'd5: intra_cands = intra_i.cand32;
      3'd4: intra_cands = intra_i.cand16[cu_i.node[1:0]-2'd1];
      3'd3: intra_cands = intra_i.cand8[i8];
      default: intra_cands = intra_i.cand4[{i8, ipu_i}];
    endcase
  end

  // MPM list of the PU being refined
  logic [2:0][5:0] mpm_d;

  always_comb begin
    if (mode_a_i == mode_b_i) begin
      if (mode_a_i < 6'd2) begin
        mpm_d = {ModeVer, ModeDc, ModePlanar};
      end else begin
        mpm_d[0] = mode_a_i;
        mpm_d[1] = 6'd2 + 6'((32'(mode_a_i) + 29) % 32);
        mpm_d[2] = 6'd2 + 6'((32'(mode_a_i) - 2 + 1) % 32);
      end
    end else begin
      mpm_d[0] = mode_a_i;
      mpm_d[1] = mode_b_i;
      if (mode_a_i != ModePlanar && mode_b_i != ModePlanar) begin
        mpm_d[2] = ModePlanar;
      end else if (mode_a_i != ModeDc && mode_b_i != ModeDc) begin
        mpm_d[2] = ModeDc;
      end else begin
        mpm_d[2] = ModeVer;
      end
    end
  end

  function automatic logic [2:0] mode_bits(input logic [5:0] mode, input logic [2:0][5:0] mpm);
    if (mode == mpm[0]) begin
      return 3'd2;
    end else if (mode == mpm[1] || mode == mpm[2]) begin
      return 3'd3;
    end
    return 3'd6;
  endfunction

  function automatic logic [4:0] rem_mode(input logic [5:0] mode, input logic [2:0][5:0] mpm);
    logic [5:0] r;
    r = mode;
    for (int i = 0; i < 3; i++) begin
      if (mpm[i] < mode) begin
        r = r - 6'd1;
      end
    end
    return r[4:0];
  endfunction

  assign ip_x_o = cu_i.x + (cu_i.nxn ? {2'b0, ipu_i[0], 2'b0} : 5'd0);
  assign ip_y_o = cu_i.y + (cu_i.nxn ? {2'b0, ipu_i[1], 2'b0} : 5'd0);

  // Luma of intra PUs up to 8x8 comes from the kept candidate prediction
  logic copy_beat_q;
  logic copy_last;

  assign luma_copy_o = (intra_pu_log2_i <= 3'd3) && !one_cand_i;
  assign copy_last = (intra_pu_log2_i == 3'd3);
  assign copy_end_o = (copy_beat_q == copy_last);
  assign copy_valid_o = (state_i == SFinIpCopy) || (state_i == SIntraCopy);
  assign copy_beat_o = {4'd0, copy_beat_q};
  assign copy_place_o = '{
          comp: CompY,
          x: ip_x_o,
          y: ip_y_o,
          log2_w: intra_pu_log2_i,
          h: 6'd1 << intra_pu_log2_i
      };

  // Intra block being predicted: candidate refinement, final luma or chroma
  logic        ip_chroma;
  comp_e       ip_comp;
  logic  [4:0] ip_bx;
  logic  [4:0] ip_by;
  logic  [2:0] ip_log2;
  logic  [5:0] ip_mode;

  always_comb begin
    ip_chroma = (state_i inside {SFinIpNbr, SFinIpCmd, SFinIpWait, SFinIpTq, SFinIpDone}) &&
        (fin_comp_i != 2'd0);
    ip_comp = !ip_chroma ? CompY : (fin_comp_i == 2'd1) ? CompCb : CompCr;
    ip_bx = ip_chroma ? (cu_i.x >> 1) : ip_x_o;
    ip_by = ip_chroma ? (cu_i.y >> 1) : ip_y_o;
    ip_log2 = ip_chroma ? chroma_tu_log2_i : intra_pu_log2_i;
    ip_mode = force_dc_i ? ModeDc : ip_chroma ? best_mode_q[0] : best_mode_q[ipu_i];
  end

  assign nb_comp_o = ip_comp;
  assign nb_x_o = ip_bx;
  assign nb_y_o = ip_by;
  assign nb_log2_o = ip_log2;
  assign ipred_comp_o = ip_comp;
  assign ipred_log2_o = ip_log2;
  assign ipred_mode_o = ip_mode;
  // Predictions wait for the previous CU's reconstruction, their neighbours
  assign ipred_cmd_valid_o = (((state_i == SIntraPred) && !luma_copy_o) ||
                              (state_i == SFinIpCmd)) && store_free_i;
  assign ip_push_o = ipred_cmd_valid_o && ipred_cmd_ready_i;
  assign ip_place_o = '{
          comp: ip_comp,
          x: ip_bx,
          y: ip_by,
          log2_w: ip_log2,
          h: 6'd1 << ip_log2
      };

  // Candidates of the PU being refined
  assign cand_rows_ok_o = (6'(ip_y_o) + (6'd1 << intra_pu_log2_i)) <= luma_rows_i;
  assign cand_start_o = (state_i == SCandNbr) && cand_rows_ok_o && !one_cand_i && store_free_i;
  assign cand_modes_o = intra_cands;
  assign cand_mpm_o = mpm_d;
  assign cand_log2_o = intra_pu_log2_i;

  // Mode of the PU once its candidates are compared, or candidate 0 alone
  logic [5:0] cand_mode;

  assign cand_taken_o = (state_i == SCandRun) && (cand_done_i || one_cand_i);
  assign cand_mode = force_dc_i ? ModeDc : one_cand_i ? intra_cands[0] : cand_best_i;

  // Rate of the intra choice before its residual: the CU's mode without the
  // intra check, else the mode of PU 0 as its prediction starts
  logic [5:0] rate_mode;

  assign rate_mode = (state_i == SCandRun) ? cand_mode : best_mode_q[0];
  assign mode_rate_valid_o = (cand_taken_o && !cu_i.intra_only && no_intra_check_i) ||
      ((state_i == SIntraCopy) && copy_end_o) ||
      ((state_i == SIntraPred) && !luma_copy_o && ipred_cmd_ready_i && store_free_i);
  assign mode_rate_o = RateW'(3) + RateW'(cu_i.log2_size == 3'd3) + RateW'(mode_bits(
      rate_mode, mpm_q
  ));

  // MPM fields are kept per intra PU as they are decided
  logic [3:0]      prev_flag_q;
  logic [3:0][1:0] mpm_idx_q;
  logic [3:0][4:0] rem_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mpm_q <= '0;
      best_mode_q <= '0;
      prev_flag_q <= '0;
      mpm_idx_q <= '0;
      rem_q <= '0;
      copy_beat_q <= 1'b0;
    end else if (!clear_i) begin
      unique case (state_i)
        SCuStart: begin
          best_mode_q <= {4{ModeDc}};
          prev_flag_q <= '0;
          mpm_idx_q <= '0;
          rem_q <= '0;
        end
        SCandNbr: begin
          if (cand_rows_ok_o) begin
            mpm_q <= mpm_d;
          end
        end
        SCandRun: begin
          if (cand_taken_o) begin
            best_mode_q[ipu_i] <= cand_mode;
          end
        end
        SIntraCopy: begin
          copy_beat_q <= copy_beat_q + 1'b1;
          if (copy_end_o) begin
            copy_beat_q <= 1'b0;
          end
        end
        SFinIpCopy: begin
          if (ip_batch_i) begin
            copy_beat_q <= copy_beat_q + 1'b1;
            if (copy_end_o) begin
              copy_beat_q <= 1'b0;
            end
          end
        end
        default: ;
      endcase

      // MPM coding of the refined mode, fixed with the mode
      if (cand_taken_o) begin
        prev_flag_q[ipu_i] <= (cand_mode == mpm_q[0]) || (cand_mode == mpm_q[1]) ||
            (cand_mode == mpm_q[2]);
        mpm_idx_q[ipu_i] <= (cand_mode == mpm_q[0]) ? 2'd0 : (cand_mode == mpm_q[1]) ? 2'd1 : 2'd2;
        rem_q[ipu_i] <= rem_mode(cand_mode, mpm_q);
      end
    end
  end

  // A CU forced by the frame-bit guard is DC 2Nx2N, whatever its PU 0 chose
  logic       dc_in_mpm;
  logic [1:0] dc_mpm_idx;

  assign dc_in_mpm  = (mpm_q[0] == ModeDc) || (mpm_q[1] == ModeDc) || (mpm_q[2] == ModeDc);
  assign dc_mpm_idx = (mpm_q[0] == ModeDc) ? 2'd0 : (mpm_q[1] == ModeDc) ? 2'd1 : 2'd2;

  always_comb begin
    best_mode_o = best_mode_q;
    prev_flag_o = prev_flag_q;
    mpm_idx_o = mpm_idx_q;
    rem_o = rem_q;
    if (force_dc_i) begin
      best_mode_o = {4{ModeDc}};
      prev_flag_o[0] = dc_in_mpm;
      mpm_idx_o[0] = dc_mpm_idx;
      rem_o[0] = rem_mode(ModeDc, mpm_q);
    end
  end

  logic unused_intra;
  assign unused_intra = ^{intra_i, cu_i.part};

  `ALR_ASSERT(seq_ipred_cmd_hold,
              ipred_cmd_valid_o && !ipred_cmd_ready_i && !clear_i |=> ipred_cmd_valid_o || clear_i)
  `ALR_ASSERT(seq_ipred_cmd_stable, ipred_cmd_valid_o && !ipred_cmd_ready_i && !clear_i |=> $stable
                                    (ipred_mode_o) || clear_i)

endmodule
