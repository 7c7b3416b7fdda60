// Local copy of the S2 source CTU luma for the SATD path. When the S2 token
// changes, the 32 rows are requested one per cycle and stored as they return,
// and ready_o rises when all are in. The rows sit in eight banks by row mod 8,
// so any eight consecutive rows are read in one cycle.
`include "alr_assert.svh"

module alr_fme_src
  import alr_pkg::*;
  import alr_fme_pkg::*;
(
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic       clear_i,
    input  ctu_token_t token_i,
    output logic       ready_o,

    output logic     src_rd_valid_o,
    output src_rd_t  src_rd_o,
    input  logic     src_data_valid_i,
    input  pix_row_t src_data_i,

    // Eight rows of sixteen samples from (row_i, col_i) one cycle after rd_i,
    // zero past the CTU
    input  logic                             rd_i,
    input  logic [4:0]                       row_i,
    input  logic [5:0]                       col_i,
    output logic [7:0][StripW-1:0][PixW-1:0] block_o
);

  ctu_token_t loaded_q;
  logic loading_q;
  logic [5:0] req_row_q;
  logic [5:0] got_row_q;
  logic [1:0][4:0] ret_row_q;
  logic [1:0] ret_valid_q;
  logic [1:0] req_pipe_q;

  // Requests on the port, kept through a soft reset to check the returns
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_pipe_q <= '0;
    end else begin
      req_pipe_q <= {req_pipe_q[0], src_rd_valid_o};
    end
  end

  // Loading
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loaded_q    <= '0;
      loading_q   <= 1'b0;
      req_row_q   <= '0;
      got_row_q   <= '0;
      ret_valid_q <= '0;
      ret_row_q   <= '0;
    end else if (clear_i) begin
      loaded_q    <= '0;
      loading_q   <= 1'b0;
      req_row_q   <= '0;
      got_row_q   <= '0;
      ret_valid_q <= '0;
      ret_row_q   <= '0;
    end else begin
      ret_valid_q <= {ret_valid_q[0], src_rd_valid_o};
      ret_row_q   <= {ret_row_q[0], src_rd_o.row};
      if (token_i.valid && token_i != loaded_q) begin
        // Rows still on their way belong to the old CTU and are dropped
        loaded_q    <= token_i;
        loading_q   <= 1'b1;
        req_row_q   <= '0;
        got_row_q   <= '0;
        ret_valid_q <= '0;
      end else begin
        if (src_rd_valid_o) begin
          req_row_q <= req_row_q + 1'b1;
        end
        if (src_data_valid_i && ret_valid_q[1] && loading_q) begin
          got_row_q <= got_row_q + 1'b1;
          if (got_row_q == 6'd31) begin
            loading_q <= 1'b0;
          end
        end
      end
    end
  end

  assign src_rd_valid_o = loading_q && (req_row_q < 6'd32) && !(token_i != loaded_q);
  assign src_rd_o.bank = loaded_q.src_bank;
  assign src_rd_o.comp = CompY;
  assign src_rd_o.row = req_row_q[4:0];
  assign ready_o = !loading_q && loaded_q.valid && (token_i == loaded_q);

  // Row banks
  logic [7:0] bank_we;
  logic [7:0][1:0] bank_raddr;
  pix_row_t [7:0] bank_rdata;
  logic [2:0] rot_q;
  logic [5:0] col_q;

  for (genvar b = 0; b < 8; b++) begin : g_bank
    assign bank_we[b] = src_data_valid_i && ret_valid_q[1] && (ret_row_q[1][2:0] == 3'(b));

    // The bank's row among the eight is the first one at or after row_i with
    // the bank's low bits; its address is that row's upper bits
    logic [2:0] ahead;
    logic [2:0] unused_low;
    assign ahead = 3'(b) - row_i[2:0];
    assign {bank_raddr[b], unused_low} = row_i + 5'(ahead);

    // One address bit more than four rows need, because the wrapper's range
    // assertion compares against Depth in the address width
    alr_ram_1r1w #(
        .Width($bits(pix_row_t)),
        .Depth(4),
        .AddrW(3)
    ) u_rows (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .we_i   (bank_we[b]),
        .waddr_i({1'b0, ret_row_q[1][4:3]}),
        .wdata_i(src_data_i),
        .re_i   (rd_i),
        .raddr_i({1'b0, bank_raddr[b]}),
        .rdata_o(bank_rdata[b])
    );
  end

  always_ff @(posedge clk_i) begin
    if (rd_i) begin
      rot_q <= row_i[2:0];
      col_q <= col_i;
    end
  end

  // Rotate the banks back into row order, then pick sixteen columns
  for (genvar r = 0; r < 8; r++) begin : g_read_row
    pix_row_t row;
    assign row = bank_rdata[3'(rot_q+3'(r))];
    for (genvar c = 0; c < int'(StripW); c++) begin : g_read_col
      assign block_o[r][c] = (32'(col_q) + c < CtuSize) ? row[5'(32'(col_q)+c)] : '0;
    end
  end

  `ALR_ASSERT(src_data_expected, src_data_valid_i |-> req_pipe_q[1])
  `ALR_ASSERT_KNOWN(src_token_known, token_i.valid)

endmodule
