// Loop filter, stage 3. Each CTU is loaded into a work store together with
// the six luma (four chroma) lines above it from the line buffer and the six
// luma (four chroma) columns kept from the CTU to its left. All vertical edges
// are filtered, then all horizontal edges. SAO statistics are then collected
// against the source and the SAO parameters chosen, and the samples whose SAO
// output is final are written to memory in the source format, so writes lag
// the CTU by five luma columns and five luma lines.
`include "alr_assert.svh"

module alr_lf
  import alr_pkg::*;
  import alr_lf_pkg::*;
  import alr_rc_tables_pkg::MdLambdaTable;
(
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic       clear_i,
    input  frame_cfg_t cfg_i,
    input  logic       slot_start_i,
    input  token_vec_t tokens_i,
    output logic       done_o,

    // Reconstruction and edge data from alr_md
    output logic                     rec_rd_valid_o,
    output rec_rd_t                  rec_rd_o,
    input  pix_row_t                 rec_rd_data_i,
    input  dbk_edge_t [RecBanks-1:0] dbk_edge_i,

    // Source of the CTU in S3
    output logic     src_rd_valid_o,
    output src_rd_t  src_rd_o,
    input  logic     src_data_valid_i,
    input  pix_row_t src_data_i,

    // SAO parameters for alr_cabac
    output sao_param_t [SaoBanks-1:0] sao_param_o,

    // Reconstruction writes
    output logic         rec_wr_req_valid_o,
    input  logic         rec_wr_req_ready_i,
    output mem_wr_req_t  rec_wr_req_o,
    output logic         rec_wr_beat_valid_o,
    input  logic         rec_wr_beat_ready_i,
    output mem_wr_beat_t rec_wr_beat_o,
    input  logic         rec_wr_resp_valid_i,
    input  logic         rec_wr_resp_err_i
);

  // Reset release
  logic rst_n;

  alr_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  typedef enum logic [3:0] {
    LfIdle,
    LfLoad,
    LfVert,
    LfHorz,
    LfStat,
    LfDecide,
    LfLine,
    LfWrite,
    LfFlush
  } lf_state_e;

  localparam int unsigned LoadReads = 64;
  localparam int unsigned EdgeOpsVert = 32;
  localparam int unsigned EdgeOpsHorz = 36;

  lf_state_e  state_q;

  // CTU in the stage
  ctu_token_t tok_q;
  logic       last_row_q;
  logic       ten_bit_q;
  dbk_edge_t  edge_data;

  assign edge_data = dbk_edge_i[tok_q.rec_bank];

  // Work store ports
  pix_t       [ LumaLines-1:0][            7:0]      lb_luma;
  pix_t       [           1:0][ChromaLines-1:0][3:0] lb_chroma;
  pix_t       [           2:0][   LumaSpan-1:0]      work_rows_luma;
  pix_t       [           2:0][ ChromaSpan-1:0]      work_rows_cb;
  pix_t       [           2:0][ ChromaSpan-1:0]      work_rows_cr;
  logic                                              wb_row_chroma;
  logic       [           5:0]                       wb_row_idx;
  logic                                              wb_row_capture;
  pix_t       [  LumaSpan-1:0]                       wb_row_luma;
  pix_t       [ChromaSpan-1:0]                       wb_row_cb;
  pix_t       [ChromaSpan-1:0]                       wb_row_cr;
  logic                                              stat_row_chroma;
  logic       [           5:0]                       stat_row_idx;
  logic                                              stat_row_ready;
  logic                                              stat_row_advance;
  logic                                              wb_row_ready;
  logic                                              stat_row_restart;
  logic                                              wb_row_restart;

  // SAO parameters: this CTU, its left, up and up-left neighbours, and the
  // banks read by alr_cabac
  sao_param_t                                        own_sao_q;
  sao_param_t                                        left_sao_q;
  sao_param_t                                        up_sao_q;
  sao_comp_t  [           2:0]                       up_left_sao_q;
  sao_param_t [  SaoBanks-1:0]                       sao_bank_q;

  // Left CTU facts, kept for the lagging columns
  logic       [           3:0][            1:0]      prev_bs_h7_q;
  logic       [           1:0][            1:0]      prev_bs_h6_q;
  qp_t        [           3:0]                       prev_qp_q;

  // QpY of the row above per 4-column half of each line-buffer word, with
  // eight entries so that every index of the word counter is in range
  qp_t        [           7:0][            1:0]      above_qp_q;

  // Sequencing counters
  logic       [           6:0]                       load_cnt_q;
  logic       [           2:0]                       lb_cnt_q;
  logic       [           5:0]                       op_cnt_q;
  logic       [           1:0]                       hgrp_q;
  logic       [           3:0]                       hseg_q;
  logic       [           3:0]                       drain_q;
  logic                                              issue_done_q;
  logic                                              wb_started_q;
  logic       [           1:0]                       load_gap_q;
  logic                                              line_wr_q;
  logic       [           2:0]                       line_word_q;

  // Reconstruction reads, data two cycles later. They start once the
  // line-buffer words are in. A luma row, or a Cb row with the Cr row of the
  // same line, takes four cycles to store, so these reads are four cycles
  // apart. The read index goes through the luma rows, then alternates
  // between Cb and Cr.
  logic                                              rd_pend_q        [2];
  logic       [           6:0]                       rd_idx_q         [2];
  logic                                              rd_issue;
  logic                                              load_done;

  logic                                              rd_cr;
  logic       [           6:0]                       rd_next;

  assign rd_cr = (load_cnt_q >= 7'd48);
  assign rd_issue = (state_q == LfLoad) && (load_cnt_q < 7'(LoadReads)) &&
      (lb_cnt_q >= 3'(WordsPerCtu - 1)) && (load_gap_q == '0 || rd_cr);
  always_comb begin
    if (load_cnt_q < 7'd32) begin
      rd_next = load_cnt_q + 7'd1;
    end else if (!rd_cr) begin
      rd_next = load_cnt_q + 7'd16;
    end else if (load_cnt_q == 7'(LoadReads - 1)) begin
      rd_next = 7'(LoadReads);
    end else begin
      rd_next = load_cnt_q - 7'd15;
    end
  end
  assign rec_rd_valid_o = rd_issue;
  always_comb begin
    rec_rd_o.bank = tok_q.rec_bank;
    if (load_cnt_q < 7'd32) begin
      rec_rd_o.comp = CompY;
      rec_rd_o.row  = load_cnt_q[4:0];
    end else if (load_cnt_q < 7'd48) begin
      rec_rd_o.comp = CompCb;
      rec_rd_o.row  = {1'b0, load_cnt_q[3:0]};
    end else begin
      rec_rd_o.comp = CompCr;
      rec_rd_o.row  = {1'b0, load_cnt_q[3:0]};
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      rd_pend_q[0] <= 1'b0;
      rd_pend_q[1] <= 1'b0;
      rd_idx_q[0]  <= '0;
      rd_idx_q[1]  <= '0;
    end else if (clear_i) begin
      rd_pend_q[0] <= 1'b0;
      rd_pend_q[1] <= 1'b0;
    end else begin
      rd_pend_q[0] <= rd_issue;
      rd_idx_q[0]  <= load_cnt_q;
      rd_pend_q[1] <= rd_pend_q[0];
      rd_idx_q[1]  <= rd_idx_q[0];
    end
  end

  // Row held while its four word pairs go into the store. A Cb row waits
  // for the Cr row of its line, and the pair is held as one row with Cb in
  // lanes 0 to 15.
  pix_row_t                 hold_q;
  pix_t     [CtuSize/2-1:0] cb_first_q;
  logic                     hold_chroma_q;
  logic     [          4:0] hold_row_q;
  logic     [          1:0] hold_pair_q;
  logic                     hold_busy_q;
  pix_t     [          7:0] hold_words;
  logic                     hold_take;

  assign hold_take = rd_pend_q[1] && (rd_idx_q[1] < 7'd32 || rd_idx_q[1] >= 7'd48);

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      hold_busy_q   <= 1'b0;
      hold_chroma_q <= 1'b0;
      hold_row_q    <= '0;
      hold_pair_q   <= '0;
    end else if (clear_i) begin
      hold_busy_q <= 1'b0;
    end else if (hold_take) begin
      hold_busy_q   <= 1'b1;
      hold_chroma_q <= (rd_idx_q[1] >= 7'd32);
      hold_row_q    <= (rd_idx_q[1] < 7'd32) ? rd_idx_q[1][4:0] : {1'b0, rd_idx_q[1][3:0]};
      hold_pair_q   <= '0;
    end else if (hold_busy_q) begin
      hold_pair_q <= hold_pair_q + 2'd1;
      if (hold_pair_q == 2'd3) begin
        hold_busy_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_pend_q[1] && rd_idx_q[1] >= 7'd32 && rd_idx_q[1] < 7'd48) begin
      cb_first_q <= rec_rd_data_i[CtuSize/2-1:0];
    end
    if (hold_take) begin
      if (rd_idx_q[1] < 7'd32) begin
        hold_q <= rec_rd_data_i;
      end else begin
        hold_q <= {rec_rd_data_i[CtuSize/2-1:0], cb_first_q};
      end
    end
  end

  // Luma words take eight samples in a row, chroma words four of Cb and the
  // four of Cr at the same place
  always_comb begin
    for (int i = 0; i < 8; i++) begin
      if (hold_chroma_q) begin
        hold_words[i] = hold_q[16*(i/4)+4*int'(hold_pair_q)+i%4];
      end else begin
        hold_words[i] = hold_q[8*hold_pair_q+i];
      end
    end
  end

  assign load_done = (load_cnt_q == 7'(LoadReads)) && !rd_pend_q[0] && !rd_pend_q[1] &&
      !hold_busy_q;

  // Line buffer
  logic             lb_wr_issue;
  logic             lb_rd_valid;
  logic       [2:0] lb_rd_word;
  line_word_t       lb_rdata;

  alr_lf_line u_line (
      .clk_i     (clk_i),
      .rst_ni    (rst_n),
      .clear_i   (clear_i),
      .load_i    (state_q == LfLoad),
      .write_i   (line_wr_q),
      .ctu_x_i   (tok_q.ctu_x),
      .row_last_i(tok_q.row_last),
      .word_i    ((state_q == LfLoad) ? lb_cnt_q : line_word_q),
      .luma_i    (lb_luma),
      .chroma_i  (lb_chroma),
      .sao_i     (own_sao_q),
      .qp_y_i    (edge_data.qp_y),
      .left_qp_i (prev_qp_q[3]),
      .wr_issue_o(lb_wr_issue),
      .rd_valid_o(lb_rd_valid),
      .rd_word_o (lb_rd_word),
      .rdata_o   (lb_rdata)
  );

  // Edge operations
  logic              op_valid;
  edge_op_t          op;
  logic        [1:0] luma_bs;
  qp_t               luma_qp_p;
  qp_t               luma_qp_q;
  logic        [1:0] chroma_bs;
  qp_t               chroma_qp_p;
  qp_t               chroma_qp_q;
  luma_blk_t         luma_blk;
  chroma_blk_t       chroma_blk;
  logic              luma_out_valid;
  edge_op_t          luma_out_op;
  luma_blk_t         luma_out_blk;
  logic              chroma_out_valid;
  edge_op_t          chroma_out_op;
  chroma_blk_t       chroma_out_blk;
  edge_op_t          chroma_op;

  assign op_valid = ((state_q == LfVert) || (state_q == LfHorz)) && !issue_done_q;

  // Segments enter the filters a cycle after their words are read
  logic           op_valid_q;
  edge_op_t       op_q;
  logic     [1:0] luma_bs_q;
  qp_t            luma_qp_p_q;
  qp_t            luma_qp_q_q;
  edge_op_t       chroma_op_q;
  logic     [1:0] chroma_bs_q;
  qp_t            chroma_qp_p_q;
  qp_t            chroma_qp_q_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      op_valid_q <= 1'b0;
    end else begin
      op_valid_q <= op_valid && !clear_i;
    end
  end

  always_ff @(posedge clk_i) begin
    op_q          <= op;
    luma_bs_q     <= luma_bs;
    luma_qp_p_q   <= luma_qp_p;
    luma_qp_q_q   <= luma_qp_q;
    chroma_op_q   <= chroma_op;
    chroma_bs_q   <= chroma_bs;
    chroma_qp_p_q <= chroma_qp_p;
    chroma_qp_q_q <= chroma_qp_q;
  end

  alr_lf_edge u_edge (
      .dbk_en_i     (cfg_i.dbk_en),
      .width_i      (cfg_i.width),
      .height_i     (cfg_i.height),
      .ctu_x_i      (tok_q.ctu_x),
      .ctu_y_i      (tok_q.ctu_y),
      .row_last_i   (tok_q.row_last),
      .edge_data_i  (edge_data),
      .prev_bs_h7_i (prev_bs_h7_q),
      .prev_bs_h6_i (prev_bs_h6_q),
      .prev_qp_i    (prev_qp_q),
      .above_qp_i   (above_qp_q),
      .horizontal_i (state_q == LfHorz),
      .op_cnt_i     (op_cnt_q[4:0]),
      .hgrp_i       (hgrp_q),
      .hseg_i       (hseg_q),
      .luma_op_o    (op),
      .luma_bs_o    (luma_bs),
      .luma_qp_p_o  (luma_qp_p),
      .luma_qp_q_o  (luma_qp_q),
      .chroma_op_o  (chroma_op),
      .chroma_bs_o  (chroma_bs),
      .chroma_qp_p_o(chroma_qp_p),
      .chroma_qp_q_o(chroma_qp_q)
  );

  logic [12:0] ctu_px;
  logic [12:0] ctu_py;

  assign ctu_px = 13'({tok_q.ctu_x, 5'd0});
  assign ctu_py = 13'({tok_q.ctu_y, 5'd0});

  alr_lf_luma u_luma (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .clear_i    (clear_i),
      .ten_bit_i  (ten_bit_q),
      .in_valid_i (op_valid_q),
      .in_op_i    (op_q),
      .in_blk_i   (luma_blk),
      .in_bs_i    (luma_bs_q),
      .in_qp_p_i  (luma_qp_p_q),
      .in_qp_q_i  (luma_qp_q_q),
      .out_valid_o(luma_out_valid),
      .out_op_o   (luma_out_op),
      .out_blk_o  (luma_out_blk)
  );

  alr_lf_chroma u_chroma (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .clear_i    (clear_i),
      .ten_bit_i  (ten_bit_q),
      .in_valid_i (op_valid_q),
      .in_op_i    (chroma_op_q),
      .in_blk_i   (chroma_blk),
      .in_bs_i    (chroma_bs_q),
      .in_qp_p_i  (chroma_qp_p_q),
      .in_qp_q_i  (chroma_qp_q_q),
      .out_valid_o(chroma_out_valid),
      .out_op_o   (chroma_out_op),
      .out_blk_o  (chroma_out_blk)
  );

  // Work store and the luma window of the statistics and the write-back
  logic       load_start;
  logic       win_start;
  logic       win_chroma;
  logic [5:0] win_first;
  logic       win_advance;
  logic       win_ready;
  logic [5:0] win_center;
  logic       win_rd;
  logic       win_rd_chroma;
  logic [5:0] win_rd_row;
  logic [2:0] win_rd_pair;
  pix_t [7:0] win_rd_data;
  logic       wb_start;
  logic       stat_start;

  assign load_start = (state_q == LfLoad) && (load_cnt_q == '0) && (lb_cnt_q == '0);


  alr_lf_work u_work (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .load_start_i    (load_start),
      .rec_valid_i     (hold_busy_q),
      .rec_chroma_i    (hold_chroma_q),
      .rec_row_i       (hold_row_q),
      .rec_pair_i      (hold_pair_q),
      .rec_data_i      (hold_words),
      .line_valid_i    (lb_rd_valid),
      .line_word_idx_i (lb_rd_word),
      .line_word_i     (lb_rdata),
      .seg_rd_i        (op_valid),
      .luma_op_i       (op),
      .luma_blk_o      (luma_blk),
      .chroma_op_i     (chroma_op),
      .chroma_blk_o    (chroma_blk),
      .luma_valid_i    (luma_out_valid),
      .luma_out_op_i   (luma_out_op),
      .luma_out_blk_i  (luma_out_blk),
      .chroma_valid_i  (chroma_out_valid),
      .chroma_out_op_i (chroma_out_op),
      .chroma_out_blk_i(chroma_out_blk),
      .row_rd_i        (win_rd),
      .row_chroma_i    (win_rd_chroma),
      .row_rd_row_i    (win_rd_row),
      .row_rd_pair_i   (win_rd_pair),
      .row_rd_data_o   (win_rd_data),
      .line_rd_i       (state_q == LfLine && lb_cnt_q < (tok_q.row_last ? 3'd5 : 3'd4)),
      .line_sel_i      (lb_cnt_q),
      .line_luma_o     (lb_luma),
      .line_chroma_o   (lb_chroma)
  );

  // Luma rows from the first one read, then chroma rows
  always_comb begin
    win_start  = 1'b0;
    win_chroma = 1'b0;
    win_first  = 6'(LumaMargin);
    if (stat_start) begin
      win_start = 1'b1;
    end else if (stat_row_restart) begin
      win_start  = 1'b1;
      win_chroma = 1'b1;
      win_first  = 6'(ChromaMargin);
    end else if (wb_start) begin
      win_start = 1'b1;
      win_first = (tok_q.ctu_y == '0) ? 6'(LumaMargin) : 6'd1;
    end else if (wb_row_restart) begin
      win_start  = 1'b1;
      win_chroma = 1'b1;
      win_first  = (tok_q.ctu_y == '0) ? 6'(ChromaMargin) : 6'd1;
    end
  end

  assign win_advance = (state_q == LfStat) ? stat_row_advance : wb_row_capture;
  assign stat_row_ready = win_ready;
  assign wb_row_ready = win_ready;

  alr_lf_window u_window (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .clear_i    (clear_i),
      .start_i    (win_start),
      .chroma_i   (win_chroma),
      .first_i    (win_first),
      .advance_i  (win_advance),
      .ready_o    (win_ready),
      .center_o   (win_center),
      .rows_luma_o(work_rows_luma),
      .rows_cb_o  (work_rows_cb),
      .rows_cr_o  (work_rows_cr),
      .rd_o       (win_rd),
      .rd_chroma_o(win_rd_chroma),
      .rd_row_o   (win_rd_row),
      .rd_pair_o  (win_rd_pair),
      .rd_data_i  (win_rd_data)
  );

  // SAO statistics
  logic                 stat_done;
  sao_comp_stat_t [2:0] sao_stat;

  assign stat_start = (state_q == LfHorz) && issue_done_q && (drain_q == 4'd7);

  alr_lf_sao_stat u_sao_stat (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .clear_i         (clear_i),
      .start_i         (stat_start),
      .src_bank_i      (tok_q.src_bank),
      .ctu_px_i        (ctu_px),
      .ctu_py_i        (ctu_py),
      .width_i         (cfg_i.width),
      .height_i        (cfg_i.height),
      .row_last_i      (tok_q.row_last),
      .last_row_i      (last_row_q),
      .ten_bit_i       (ten_bit_q),
      .done_o          (stat_done),
      .src_rd_valid_o  (src_rd_valid_o),
      .src_rd_o        (src_rd_o),
      .src_data_valid_i(src_data_valid_i),
      .src_data_i      (src_data_i),
      .row_chroma_o    (stat_row_chroma),
      .row_idx_o       (stat_row_idx),
      .row_ready_i     (stat_row_ready),
      .row_advance_o   (stat_row_advance),
      .row_restart_o   (stat_row_restart),
      .rows_luma_i     (work_rows_luma),
      .rows_cb_i       (work_rows_cb),
      .rows_cr_i       (work_rows_cr),
      .stat_o          (sao_stat)
  );

  // SAO choice with the mode-decision lambda of the CTU's first 8x8 block
  logic              decide_done;
  sao_param_t        decide_param;
  logic       [ 5:0] lambda_idx;
  logic       [ 5:0] lambda_idx_q;
  logic       [23:0] sao_lambda;

  always_comb begin
    logic signed [7:0] q;
    q = 8'(edge_data.qp_y[0]) + (ten_bit_q ? 8'sd12 : 8'sd0);
    if (q < 8'sd0) begin
      q = '0;
    end else if (q > 8'sd63) begin
      q = 8'sd63;
    end
    lambda_idx = q[5:0];
  end

  // The table index is taken during the statistics and held for the choice.
  // We register the index rather than the lambda so that synthesis can fold
  // the multiples of the lambda in the choice's costs into the table, which
  // keeps those paths within the clock.
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      lambda_idx_q <= '0;
    end else if (state_q == LfStat) begin
      lambda_idx_q <= lambda_idx;
    end
  end

  assign sao_lambda = MdLambdaTable[lambda_idx_q];

  alr_lf_sao_decide u_sao_decide (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .clear_i     (clear_i),
      .start_i     (stat_done),
      .sao_en_i    (cfg_i.sao_en && !edge_data.sao_off),
      .ten_bit_i   (ten_bit_q),
      .lambda_i    (sao_lambda),
      .left_avail_i(tok_q.ctu_x != '0),
      .up_avail_i  (tok_q.ctu_y != '0),
      .left_i      (left_sao_q),
      .up_i        (up_sao_q),
      .stat_i      (sao_stat),
      .param_o     (decide_param),
      .done_o      (decide_done)
  );

  // SAO application on the way to memory
  pix_t [  LumaSpan-1:0] sao_row_luma;
  pix_t [ChromaSpan-1:0] sao_row_cb;
  pix_t [ChromaSpan-1:0] sao_row_cr;

  alr_lf_sao_apply u_sao_apply (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .capture_i   (wb_row_capture),
      .row_chroma_i(wb_row_chroma),
      .row_idx_i   (wb_row_idx),
      .rows_luma_i (work_rows_luma),
      .rows_cb_i   (work_rows_cb),
      .rows_cr_i   (work_rows_cr),
      .own_i       (own_sao_q.comp),
      .left_i      (left_sao_q.comp),
      .up_i        (up_sao_q.comp),
      .up_left_i   (up_left_sao_q),
      .ctu_px_i    (ctu_px),
      .ctu_py_i    (ctu_py),
      .width_i     (cfg_i.width),
      .height_i    (cfg_i.height),
      .ten_bit_i   (ten_bit_q),
      .row_luma_o  (sao_row_luma),
      .row_cb_o    (sao_row_cb),
      .row_cr_o    (sao_row_cr)
  );

  assign wb_row_luma = sao_row_luma;
  assign wb_row_cb   = sao_row_cb;
  assign wb_row_cr   = sao_row_cr;

  // Write-back
  logic       wb_busy;
  logic [7:0] wb_outstanding;

  assign wb_start = (state_q == LfWrite) && !wb_started_q;

  alr_lf_wb u_wb (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .clear_i      (clear_i),
      .start_i      (wb_start),
      .ctu_x_i      (tok_q.ctu_x),
      .ctu_y_i      (tok_q.ctu_y),
      .frame_first_i(tok_q.frame_first),
      .row_first_i  (tok_q.row_first),
      .row_last_i   (tok_q.row_last),
      .last_row_i   (last_row_q),
      .width_i      (cfg_i.width),
      .height_i     (cfg_i.height),
      .p010_i       (cfg_i.fmt == FmtP010),
      .y_base_i     (cfg_i.rec_y_base),
      .c_base_i     (cfg_i.rec_c_base),
      .stride_i     (cfg_i.rec_stride),
      .busy_o       (wb_busy),
      .row_chroma_o (wb_row_chroma),
      .row_idx_o    (wb_row_idx),
      .row_ready_i  (wb_row_ready),
      .row_capture_o(wb_row_capture),
      .row_restart_o(wb_row_restart),
      .row_luma_i   (wb_row_luma),
      .row_cb_i     (wb_row_cb),
      .row_cr_i     (wb_row_cr),
      .req_valid_o  (rec_wr_req_valid_o),
      .req_ready_i  (rec_wr_req_ready_i),
      .req_o        (rec_wr_req_o),
      .beat_valid_o (rec_wr_beat_valid_o),
      .beat_ready_i (rec_wr_beat_ready_i),
      .beat_o       (rec_wr_beat_o),
      .resp_valid_i (rec_wr_resp_valid_i),
      .outstanding_o(wb_outstanding)
  );

  // Sequencer
  logic start_ctu;
  logic done_q;

  assign start_ctu = slot_start_i && tokens_i[3].valid;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= LfIdle;
      tok_q <= '0;
      last_row_q <= 1'b0;
      ten_bit_q <= 1'b0;
      load_cnt_q <= '0;
      lb_cnt_q <= '0;
      op_cnt_q <= '0;
      hgrp_q <= '0;
      hseg_q <= '0;
      drain_q <= '0;
      issue_done_q <= 1'b0;
      wb_started_q <= 1'b0;
      load_gap_q <= '0;
      line_wr_q <= 1'b0;
      line_word_q <= '0;
      done_q <= 1'b0;
      prev_bs_h7_q <= '0;
      prev_bs_h6_q <= '0;
      prev_qp_q <= '0;
      above_qp_q <= '0;
      own_sao_q <= '0;
      left_sao_q <= '0;
      up_sao_q <= '0;
      up_left_sao_q <= '0;
      sao_bank_q <= '0;
    end else if (clear_i) begin
      state_q   <= LfIdle;
      done_q    <= 1'b0;
      line_wr_q <= 1'b0;
      hgrp_q    <= '0;
      hseg_q    <= '0;
    end else begin
      done_q <= 1'b0;
      line_wr_q <= 1'b0;
      unique case (state_q)
        LfIdle: begin
          if (start_ctu) begin
            tok_q <= tokens_i[3];
            last_row_q <= (tokens_i[3].ctu_y == cfg_i.ctu_rows - 1'b1);
            ten_bit_q <= (cfg_i.bit_depth == 4'd10);
            load_cnt_q <= '0;
            lb_cnt_q <= '0;
            load_gap_q <= '0;
            state_q <= LfLoad;
          end
        end

        // Reconstruction rows and line-buffer words
        LfLoad: begin
          if (rd_issue) begin
            load_cnt_q <= rd_next;
          end
          if (rd_issue && !rd_cr) begin
            load_gap_q <= 2'd3;
          end else if (load_gap_q != '0) begin
            load_gap_q <= load_gap_q - 2'd1;
          end
          if (lb_cnt_q != 3'(WordsPerCtu)) begin
            lb_cnt_q <= lb_cnt_q + 1'b1;
          end
          if (lb_rd_valid) begin
            above_qp_q[lb_rd_word] <= {lb_rdata.qp_right, lb_rdata.qp_left};
          end
          if (lb_rd_valid && lb_rd_word == '0) begin
            up_sao_q <= lb_rdata.sao;
            up_left_sao_q <= up_sao_q.comp;
          end
          if (load_done) begin
            op_cnt_q <= '0;
            issue_done_q <= 1'b0;
            drain_q <= '0;
            state_q <= LfVert;
          end
        end

        // Vertical then horizontal edges, each phase drained before the next
        LfVert, LfHorz: begin
          if (!issue_done_q) begin
            if (op_cnt_q == ((state_q == LfVert) ? 6'(EdgeOpsVert - 1) : 6'(EdgeOpsHorz - 1))) begin
              issue_done_q <= 1'b1;
            end
            op_cnt_q <= op_cnt_q + 1'b1;
            if (state_q == LfHorz) begin
              if (hseg_q == 4'd8) begin
                hseg_q <= '0;
                hgrp_q <= hgrp_q + 1'b1;
              end else begin
                hseg_q <= hseg_q + 1'b1;
              end
            end
          end else begin
            drain_q <= drain_q + 1'b1;
            if (drain_q == 4'd7) begin
              op_cnt_q <= '0;
              hgrp_q <= '0;
              hseg_q <= '0;
              issue_done_q <= 1'b0;
              drain_q <= '0;
              lb_cnt_q <= '0;
              wb_started_q <= 1'b0;
              state_q <= (state_q == LfVert) ? LfHorz : LfStat;
            end
          end
        end

        // SAO statistics, then the choice
        LfStat: begin
          if (stat_done) begin
            state_q <= LfDecide;
          end
        end

        LfDecide: begin
          if (decide_done) begin
            own_sao_q <= decide_param;
            sao_bank_q[tok_q.sao_bank] <= decide_param;
            wb_started_q <= 1'b0;
            lb_cnt_q <= '0;
            state_q <= LfLine;
          end
        end

        // Bottom lines to the line buffer, each word a cycle after its read
        LfLine: begin
          if (lb_cnt_q < (tok_q.row_last ? 3'd5 : 3'd4)) begin
            line_wr_q   <= 1'b1;
            line_word_q <= lb_cnt_q;
            lb_cnt_q    <= lb_cnt_q + 1'b1;
          end else if (!line_wr_q) begin
            state_q <= LfWrite;
          end
        end

        LfWrite: begin
          wb_started_q <= 1'b1;
          if (wb_started_q && !wb_busy) begin
            for (int e = 0; e < 4; e++) begin
              prev_bs_h7_q[e] <= edge_data.bs_h[e][7];
              prev_qp_q[e] <= qp_at(edge_data.qp_y, 2'(e), 2'd3);
            end
            prev_bs_h6_q[0] <= edge_data.bs_h[0][6];
            prev_bs_h6_q[1] <= edge_data.bs_h[2][6];
            left_sao_q <= own_sao_q;
            if (tok_q.frame_last) begin
              state_q <= LfFlush;
            end else begin
              done_q  <= 1'b1;
              state_q <= LfIdle;
            end
          end
        end

        // Last CTU of the picture: every write response must be back
        LfFlush: begin
          if (wb_outstanding == '0) begin
            done_q  <= 1'b1;
            state_q <= LfIdle;
          end
        end

        default: state_q <= LfIdle;
      endcase
    end
  end

  assign done_o = done_q;

  assign sao_param_o = sao_bank_q;

  // Error responses are counted by alr_fetch, and only part of the configuration,
  // the tokens and the operation tags is needed here
  logic unused_inputs;
  assign unused_inputs = ^{rec_wr_resp_err_i, cfg_i, tokens_i, tok_q, luma_out_op, edge_data,
                           stat_row_chroma};

  `ALR_ASSERT(lf_start_when_idle, start_ctu |-> state_q == LfIdle)
  `ALR_ASSERT(lf_line_written_once, lb_wr_issue |-> state_q == LfLine)
  `ALR_ASSERT(lf_stat_window_row, stat_row_advance |-> win_center == stat_row_idx)
  `ALR_ASSERT(lf_wb_window_row, win_advance && state_q == LfWrite |-> win_center == wb_row_idx)
  `ALR_ASSERT(lf_outputs_in_phase, luma_out_valid |-> state_q inside {LfVert, LfHorz})
  `ALR_ASSERT(lf_phase_order,
              chroma_out_valid |-> luma_out_valid || state_q inside {LfVert, LfHorz})
  `ALR_ASSERT_KNOWN(lf_valid_known, {
                    done_o, rec_rd_valid_o, rec_wr_req_valid_o, rec_wr_beat_valid_o})
  `ALR_COVER(lf_flush_wait, state_q == LfFlush && wb_outstanding != '0)

endmodule
