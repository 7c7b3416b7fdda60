// Reconstruction write-back of alr_lf. For each CTU it writes the samples whose
// SAO output is final: luma rows first, then chroma rows, each row one INCR
// burst of 16-byte beats split at 4 KB boundaries, with byte strobes for the
// row ends. A row is selected in the work store once its luma window is
// there, goes through SAO in the next cycle and is copied out before its
// beats go out.
`include "alr_assert.svh"

module alr_lf_wb
  import alr_pkg::*;
  import alr_lf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    // CTU to write
    input  logic                start_i,
    input  logic [ CtuColW-1:0] ctu_x_i,
    input  logic [ CtuRowW-1:0] ctu_y_i,
    input  logic                frame_first_i,
    input  logic                row_first_i,
    input  logic                row_last_i,
    input  logic                last_row_i,
    input  logic [ PicDimW-1:0] width_i,
    input  logic [ PicDimW-1:0] height_i,
    input  logic                p010_i,
    input  logic [AxiAddrW-1:0] y_base_i,
    input  logic [AxiAddrW-1:0] c_base_i,
    input  logic [        15:0] stride_i,
    output logic                busy_o,

    // Row of the work store, after SAO
    output logic                  row_chroma_o,
    output logic [           5:0] row_idx_o,
    input  logic                  row_ready_i,
    output logic                  row_capture_o,
    output logic                  row_restart_o,
    input  pix_t [  LumaSpan-1:0] row_luma_i,
    input  pix_t [ChromaSpan-1:0] row_cb_i,
    input  pix_t [ChromaSpan-1:0] row_cr_i,

    // Write client
    output logic               req_valid_o,
    input  logic               req_ready_i,
    output mem_wr_req_t        req_o,
    output logic               beat_valid_o,
    input  logic               beat_ready_i,
    output mem_wr_beat_t       beat_o,
    input  logic               resp_valid_i,
    output logic         [7:0] outstanding_o
);

  typedef enum logic [2:0] {
    WbIdle,
    WbRow,
    WbSao,
    WbReq,
    WbBeat
  } wb_state_e;

  wb_state_e                  state_q;

  // CTU geometry
  logic      [  AxiAddrW-1:0] y_row0_q;
  logic      [  AxiAddrW-1:0] c_row0_q;
  logic                       chroma_q;
  logic      [           5:0] row_q;
  logic      [           5:0] luma_hi_q;
  logic      [           5:0] chroma_lo_q;
  logic      [           5:0] chroma_hi_q;
  logic      [          12:0] luma_x0_q;
  logic      [          12:0] luma_x1_q;
  logic      [          12:0] chroma_x0_q;
  logic      [          12:0] chroma_x1_q;
  logic      [  AxiAddrW-1:0] y_addr_q;
  logic      [  AxiAddrW-1:0] c_addr_q;

  // Row being written
  pix_t      [  LumaSpan-1:0] luma_q;
  pix_t      [ChromaSpan-1:0] cb_q;
  pix_t      [ChromaSpan-1:0] cr_q;
  logic      [  AxiAddrW-1:0] beat_addr_q;
  logic      [          13:0] byte_lo_q;
  logic      [          13:0] byte_hi_q;
  logic      [          13:0] beat_off_q;
  logic      [           7:0] beats_left_q;
  logic      [           4:0] burst_left_q;
  logic      [           7:0] outstanding_q;
  logic      [          12:0] ctu_px_q;
  logic      [          12:0] ctu_cx_q;

  // Picture coordinates of the CTU origin
  logic      [          12:0] ctu_px;
  logic      [          12:0] ctu_py;
  logic      [          12:0] ctu_cx;
  logic      [          12:0] ctu_cy;

  assign ctu_px = 13'({ctu_x_i, 5'd0});
  assign ctu_py = 13'({ctu_y_i, 5'd0});
  assign ctu_cx = 13'({ctu_x_i, 4'd0});
  assign ctu_cy = 13'({ctu_y_i, 4'd0});

  function automatic logic [12:0] min13(input logic [12:0] a, input logic [12:0] b);
    return (a < b) ? a : b;
  endfunction

  // Row geometry in bytes from the row start, and the first beat
  logic [12:0] x0;
  logic [12:0] x1;
  logic [13:0] byte_lo;
  logic [13:0] byte_hi;
  logic [9:0] first_beat;
  logic [9:0] end_beat;
  logic [AxiAddrW-1:0] row_addr;

  always_comb begin
    x0 = chroma_q ? chroma_x0_q : luma_x0_q;
    x1 = chroma_q ? chroma_x1_q : luma_x1_q;
    unique case ({
      chroma_q, p010_i
    })
      2'b00: begin
        byte_lo = {1'b0, x0};
        byte_hi = {1'b0, x1};
      end
      2'b01: begin
        byte_lo = {x0, 1'b0};
        byte_hi = {x1, 1'b0};
      end
      2'b10: begin
        byte_lo = {x0, 1'b0};
        byte_hi = {x1, 1'b0};
      end
      default: begin
        byte_lo = {x0[11:0], 2'b0};
        byte_hi = {x1[11:0], 2'b0};
      end
    endcase
    first_beat = byte_lo[13:4];
    end_beat   = 10'((byte_hi + 14'd15) >> 4);
    row_addr   = chroma_q ? c_addr_q : y_addr_q;
  end

  // Burst length within the 4 KB page
  logic [8:0] page_beats;
  logic [7:0] burst_beats;

  assign page_beats  = 9'd256 - 9'(beat_addr_q[11:4]);
  assign burst_beats = (9'(beats_left_q) < page_beats) ? beats_left_q : page_beats[7:0];

  // Next row
  logic       rows_left;
  logic [5:0] next_row;
  logic       next_chroma;

  always_comb begin
    rows_left = 1'b1;
    next_row = row_q + 1'b1;
    next_chroma = chroma_q;
    if (!chroma_q && next_row == luma_hi_q) begin
      next_chroma = 1'b1;
      next_row = chroma_lo_q;
    end else if (chroma_q && next_row == chroma_hi_q) begin
      rows_left = 1'b0;
    end
  end

  logic beat_take;
  logic req_take;

  assign req_take  = req_valid_o && req_ready_i;
  assign beat_take = beat_valid_o && beat_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= WbIdle;
      y_row0_q <= '0;
      c_row0_q <= '0;
      chroma_q <= 1'b0;
      row_q <= '0;
      luma_hi_q <= '0;
      chroma_lo_q <= '0;
      chroma_hi_q <= '0;
      luma_x0_q <= '0;
      luma_x1_q <= '0;
      chroma_x0_q <= '0;
      chroma_x1_q <= '0;
      y_addr_q <= '0;
      c_addr_q <= '0;
      beat_addr_q <= '0;
      byte_lo_q <= '0;
      byte_hi_q <= '0;
      beat_off_q <= '0;
      beats_left_q <= '0;
      burst_left_q <= '0;
      ctu_px_q <= '0;
      ctu_cx_q <= '0;
    end else if (clear_i) begin
      state_q <= WbIdle;
    end else begin
      unique case (state_q)
        WbIdle: begin
          if (start_i) begin
            logic [AxiAddrW-1:0] y_row0;
            logic [AxiAddrW-1:0] c_row0;
            if (frame_first_i) begin
              y_row0 = y_base_i;
              c_row0 = c_base_i;
            end else if (row_first_i) begin
              y_row0 = y_row0_q + (AxiAddrW'(stride_i) << 5);
              c_row0 = c_row0_q + (AxiAddrW'(stride_i) << 4);
            end else begin
              y_row0 = y_row0_q;
              c_row0 = c_row0_q;
            end
            y_row0_q <= y_row0;
            c_row0_q <= c_row0;
            ctu_px_q <= ctu_px;
            ctu_cx_q <= ctu_cx;

            // Rows: five luma and three chroma lines of the row above lag
            // behind, and row_q counts work-array rows
            chroma_lo_q <= (ctu_y_i == '0) ? 6'(ChromaMargin) : 6'd1;
            luma_hi_q <= last_row_i ? 6'(min13(
                13'(LumaSpan), 13'(height_i) - ctu_py + 13'(LumaMargin)
            )) : 6'd33;
            chroma_hi_q <= last_row_i ? 6'(min13(
                13'(ChromaSpan), 13'(height_i >> 1) - ctu_cy + 13'(ChromaMargin)
            )) : 6'd17;
            y_addr_q <= (ctu_y_i == '0) ? y_row0 : y_row0 - AxiAddrW'(5 * 32'(stride_i));
            c_addr_q <= (ctu_y_i == '0) ? c_row0 : c_row0 - AxiAddrW'(3 * 32'(stride_i));
            chroma_q <= 1'b0;
            row_q <= (ctu_y_i == '0) ? 6'(LumaMargin) : 6'd1;

            // Columns: five luma and three chroma columns of the left CTU lag behind
            luma_x0_q <= (ctu_x_i == '0) ? '0 : ctu_px - 13'd5;
            chroma_x0_q <= (ctu_x_i == '0) ? '0 : ctu_cx - 13'd3;
            luma_x1_q <= min13(ctu_px + (row_last_i ? 13'd32 : 13'd27), 13'(width_i));
            chroma_x1_q <= min13(ctu_cx + (row_last_i ? 13'd16 : 13'd13), 13'(width_i >> 1));
            state_q <= WbRow;
          end
        end

        // Set up the bursts while the row goes through SAO, then copy it
        WbRow: begin
          if (row_ready_i) begin
            beat_addr_q <= row_addr + AxiAddrW'({first_beat, 4'd0});
            byte_lo_q <= byte_lo;
            byte_hi_q <= byte_hi;
            beat_off_q <= {first_beat, 4'd0};
            beats_left_q <= 8'(end_beat - first_beat);
            state_q <= WbSao;
          end
        end

        WbSao: begin
          luma_q  <= row_luma_i;
          cb_q    <= row_cb_i;
          cr_q    <= row_cr_i;
          state_q <= WbReq;
        end

        WbReq: begin
          if (req_take) begin
            burst_left_q <= 5'(burst_beats);
            state_q <= WbBeat;
          end
        end

        WbBeat: begin
          if (beat_take) begin
            beat_addr_q  <= beat_addr_q + AxiAddrW'(16);
            beat_off_q   <= beat_off_q + 14'd16;
            beats_left_q <= beats_left_q - 1'b1;
            burst_left_q <= burst_left_q - 1'b1;
            if (burst_left_q == 5'd1) begin
              if (beats_left_q != 8'd1) begin
                state_q <= WbReq;
              end else if (rows_left) begin
                row_q <= next_row;
                chroma_q <= next_chroma;
                if (chroma_q) begin
                  c_addr_q <= c_addr_q + AxiAddrW'(stride_i);
                end else begin
                  y_addr_q <= y_addr_q + AxiAddrW'(stride_i);
                end
                state_q <= WbRow;
              end else begin
                state_q <= WbIdle;
              end
            end
          end
        end

        default: state_q <= WbIdle;
      endcase
    end
  end

  // Outstanding write responses
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else if (clear_i) begin
      outstanding_q <= '0;
    end else begin
      unique case ({
        req_take, resp_valid_i && outstanding_q != '0
      })
        2'b10:   outstanding_q <= outstanding_q + 1'b1;
        2'b01:   outstanding_q <= outstanding_q - 1'b1;
        default: outstanding_q <= outstanding_q;
      endcase
    end
  end

  // Beat data: byte j of the beat holds a sample picked from the copied row
  function automatic pix_t pick_luma(input pix_t [LumaSpan-1:0] row, input logic [13:0] idx);
    return (idx < 14'(LumaSpan)) ? row[idx[5:0]] : '0;
  endfunction

  function automatic pix_t pick_chroma(input pix_t [ChromaSpan-1:0] row, input logic [13:0] idx);
    return (idx < 14'(ChromaSpan)) ? row[idx[4:0]] : '0;
  endfunction

  mem_wr_beat_t beat;

  always_comb begin
    beat = '0;
    beat.last = (burst_left_q == 5'd1);
    for (int j = 0; j < 16; j++) begin
      logic        in_range;
      logic [13:0] offset;
      logic [13:0] idx;
      pix_t        sample;
      logic [ 7:0] value;
      offset   = beat_off_q + 14'(j);
      in_range = (offset >= byte_lo_q) && (offset < byte_hi_q);

      // Work array column of the sample, negative values wrap and read as zero
      unique case ({
        chroma_q, p010_i
      })
        2'b00: begin
          idx = offset + 14'(LumaMargin) - {1'b0, ctu_px_q};
          sample = pick_luma(luma_q, idx);
        end
        2'b01: begin
          idx = (offset >> 1) + 14'(LumaMargin) - {1'b0, ctu_px_q};
          sample = pick_luma(luma_q, idx);
        end
        2'b10: begin
          idx = (offset >> 1) + 14'(ChromaMargin) - {1'b0, ctu_cx_q};
          sample = offset[0] ? pick_chroma(cr_q, idx) : pick_chroma(cb_q, idx);
        end
        default: begin
          idx = (offset >> 2) + 14'(ChromaMargin) - {1'b0, ctu_cx_q};
          sample = offset[1] ? pick_chroma(cr_q, idx) : pick_chroma(cb_q, idx);
        end
      endcase

      if (!p010_i) begin
        value = sample[7:0];
      end else if (offset[0]) begin
        value = sample[9:2];
      end else begin
        value = {sample[1:0], 6'd0};
      end
      beat.data[j*8+:8] = in_range ? value : 8'd0;
      beat.strb[j] = in_range;
    end
  end

  assign busy_o = (state_q != WbIdle);
  assign row_chroma_o = chroma_q;
  assign row_idx_o = row_q;
  assign row_capture_o = (state_q == WbRow) && row_ready_i;
  assign row_restart_o = (state_q == WbBeat) && beat_take && (burst_left_q == 5'd1) &&
      (beats_left_q == 8'd1) && rows_left && next_chroma && !chroma_q;
  assign req_valid_o = (state_q == WbReq);
  assign req_o.addr = beat_addr_q;
  assign req_o.len = 4'(burst_beats - 1'b1);
  assign beat_valid_o = (state_q == WbBeat);
  assign beat_o = beat;
  assign outstanding_o = outstanding_q;

  // The soft reset withdraws a pending request or beat, and the port stage of
  // alr_fetch completes the burst
  `ALR_ASSERT_HANDSHAKE(wb_req, req_valid_o, req_ready_i, req_o, clk_i, rst_ni, clear_i)
  `ALR_ASSERT_HANDSHAKE(wb_beat, beat_valid_o, beat_ready_i, beat_o, clk_i, rst_ni, clear_i)
  `ALR_ASSERT(wb_burst_len, req_valid_o |-> burst_beats != '0 && burst_beats <= 8'(AxiMaxBurst))
  `ALR_ASSERT(wb_no_4k_cross,
              req_valid_o |-> (req_o.addr[11:0] + 13'({req_o.len, 4'd0})) < 13'h1000)
  `ALR_ASSERT(wb_aligned, req_valid_o |-> req_o.addr[3:0] == '0)
  `ALR_ASSERT(wb_resp_expected, resp_valid_i |-> outstanding_q != '0)
  `ALR_COVER(wb_split_4k, req_take && burst_beats < beats_left_q)

endmodule
