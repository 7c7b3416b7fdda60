// Motion field writer: the two 16x16 rows of a CTU as one 16-byte beat each
`include "alr_assert.svh"

module alr_md_mvw
  import alr_pkg::*;
  import alr_md_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    input  logic                      start_i,
    input  logic       [AxiAddrW-1:0] base_i,
    input  logic       [        15:0] stride_i,
    input  logic       [ PicDimW-1:0] pic_x_i,
    input  logic       [ PicDimW-1:0] pic_y_i,
    input  logic       [ PicDimW-1:0] width_i,
    input  logic       [ PicDimW-1:0] height_i,
    input  line_info_t [         3:0] corner_i,
    output logic                      busy_o,

    output logic         req_valid_o,
    input  logic         req_ready_i,
    output mem_wr_req_t  req_o,
    output logic         beat_valid_o,
    input  logic         beat_ready_i,
    output mem_wr_beat_t beat_o,
    input  logic         resp_valid_i,
    input  logic         resp_err_i
);

  typedef enum logic [1:0] {
    MvwIdle,
    MvwReq,
    MvwBeat
  } mvw_state_e;

  mvw_state_e                     state_q;
  logic                           row_q;
  line_info_t [         3:0]      blk_q;
  logic       [AxiAddrW-1:0]      addr_q;
  logic       [         1:0][1:0] inside_q;

  function automatic logic [63:0] entry(input logic inter, input mv_t mv);
    logic [63:0] e;
    e = '0;
    if (inter) begin
      e[15:0] = mv.x;
      e[31:16] = mv.y;
      e[32] = 1'b1;
    end
    return e;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= MvwIdle;
      row_q <= 1'b0;
      addr_q <= '0;
      inside_q <= '0;
      blk_q <= '0;
    end else if (clear_i) begin
      state_q <= MvwIdle;
      row_q   <= 1'b0;
    end else begin
      unique case (state_q)
        MvwIdle: begin
          if (start_i) begin
            blk_q <= corner_i;
            row_q <= 1'b0;
            addr_q <= base_i + AxiAddrW'(pic_y_i >> 4) * AxiAddrW'(stride_i) +
                AxiAddrW'(pic_x_i >> 1);
            for (int r = 0; r < 2; r++) begin
              for (int c = 0; c < 2; c++) begin
                inside_q[r][c] <= (pic_x_i + PicDimW'(16 * c) < width_i) &&
                    (pic_y_i + PicDimW'(16 * r) < height_i);
              end
            end
            state_q <= MvwReq;
          end
        end
        MvwReq: begin
          if (inside_q[row_q] == '0) begin
            state_q <= row_q ? MvwIdle : MvwReq;
            row_q   <= 1'b1;
            addr_q  <= addr_q + AxiAddrW'(stride_i);
          end else if (req_ready_i) begin
            state_q <= MvwBeat;
          end
        end
        default: begin
          if (beat_ready_i) begin
            state_q <= row_q ? MvwIdle : MvwReq;
            row_q   <= 1'b1;
            addr_q  <= addr_q + AxiAddrW'(stride_i);
          end
        end
      endcase
    end
  end

  assign busy_o = (state_q != MvwIdle);
  assign req_valid_o = (state_q == MvwReq) && (inside_q[row_q] != '0);
  assign req_o.addr = addr_q;
  assign req_o.len = '0;
  assign beat_valid_o = (state_q == MvwBeat);
  assign beat_o.data = {
    entry(blk_q[{row_q, 1'b1}].inter, blk_q[{row_q, 1'b1}].mv),
    entry(blk_q[{row_q, 1'b0}].inter, blk_q[{row_q, 1'b0}].mv)
  };
  assign beat_o.strb = {{8{inside_q[row_q][1]}}, {8{inside_q[row_q][0]}}};
  assign beat_o.last = 1'b1;

  // Write errors are counted by alr_fetch; the field stays as written
  logic unused_resp;
  assign unused_resp = resp_valid_i ^ resp_err_i ^ (^{blk_q[0].nz, blk_q[1].nz, blk_q[2].nz,
      blk_q[3].nz});

  // Handshakes restart after a soft reset, which drops any offer in flight
  `ALR_ASSERT(mvw_req_hold, req_valid_o && !req_ready_i && !clear_i |=> req_valid_o || clear_i)
  `ALR_ASSERT(mvw_req_stable, req_valid_o && !req_ready_i && !clear_i |=> $stable(req_o) || clear_i)
  `ALR_ASSERT(mvw_beat_hold, beat_valid_o && !beat_ready_i && !clear_i |=> beat_valid_o || clear_i)
  `ALR_ASSERT(mvw_beat_stable, beat_valid_o && !beat_ready_i && !clear_i |=> $stable(beat_o)
                               || clear_i)
  `ALR_ASSERT(mvw_addr_aligned, req_valid_o |-> req_o.addr[3:0] == '0)

endmodule
