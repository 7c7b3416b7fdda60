// S1 results of the last three CTUs, one bank per search-result token bank
`include "alr_assert.svh"

module alr_md_sres
  import alr_pkg::*;
(
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic       [1:0] wr_bank_i,
    input  logic             ime_valid_i,
    input  ime_res_t         ime_i,
    input  logic             intra_valid_i,
    input  intra_res_t       intra_i,
    input  logic             rc_valid_i,
    input  rc_res_t          rc_i,
    input  logic       [1:0] rd_bank_i,
    output ime_res_t         ime_o,
    output intra_res_t       intra_o,
    output rc_res_t          rc_o
);

  ime_res_t   [SresBanks-1:0] ime_q;
  intra_res_t [SresBanks-1:0] intra_q;
  rc_res_t    [SresBanks-1:0] rc_q;

  always_ff @(posedge clk_i) begin
    for (int b = 0; b < SresBanks; b++) begin
      if (wr_bank_i == 2'(b)) begin
        if (ime_valid_i) begin
          ime_q[b] <= ime_i;
        end
        if (intra_valid_i) begin
          intra_q[b] <= intra_i;
        end
        if (rc_valid_i) begin
          rc_q[b] <= rc_i;
        end
      end
    end
  end

  assign ime_o = ime_q[rd_bank_i];
  assign intra_o = intra_q[rd_bank_i];
  assign rc_o = rc_q[rd_bank_i];

  `ALR_ASSERT(sres_wr_bank_range,
              (ime_valid_i || intra_valid_i || rc_valid_i) |-> wr_bank_i < 2'(SresBanks))
  `ALR_ASSERT(sres_rd_bank_range, rd_bank_i < 2'(SresBanks))

endmodule
