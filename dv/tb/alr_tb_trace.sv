// Decision trace taken where alr_cabac reads the syntax records
module alr_tb_trace
  import alr_pkg::*;
  import alr_tb_pkg::*;
(
    input logic             clk_i,
    input logic             rst_ni,
    input logic             slot_start_i,
    input logic             token_valid_i,
    input logic             syn_rd_valid_i,
    input logic       [3:0] syn_rd_idx_i,
    input cu_syn_t          syn_rd_cu_i,
    input ctu_syn_t         ctu_syn_i,
    input sao_param_t       sao_param_i,
    input logic             flush_i
);

  int               frame_ctus = 0;
  int               current_idx;
  bit               pending = 0;
  bit               have_ctu = 0;
  ctu_syn_t         ctu_record;
  sao_param_t       sao_record;
  cu_syn_t          cu_records       [MaxCusPerCtu];
  bit               cu_seen          [MaxCusPerCtu];
  bit               read_pending = 0;
  logic       [3:0] read_idx;

  // Fields go through int so that signed fields print as small numbers in every simulator
  function automatic string join_fields(string name, int values[$]);
    string line = name;
    foreach (values[i]) line = {line, $sformatf(" %0d", values[i])};
    return line;
  endfunction

  function automatic string format_cu(cu_syn_t cu);
    string line = join_fields("cu", '{int'(cu.x8), int'(cu.y8), int'(cu.log2_size)});
    line = {line, " ", join_fields("pred", '{int'(cu.pred)})};
    line = {line, " ", join_fields("part", '{int'(cu.part)})};
    line = {
      line,
      " ",
      join_fields(
          "merge",
          '{
              int'(cu.merge_flag[0]),
              int'(cu.merge_flag[1]),
              int'(cu.merge_idx[0]),
              int'(cu.merge_idx[1])
          }
      )
    };
    line = {line, " ", join_fields("mvp", '{int'(cu.mvp_flag[0]), int'(cu.mvp_flag[1])})};
    line = {
      line,
      " ",
      join_fields(
          "mvd", '{int'(cu.mvd[0].x), int'(cu.mvd[0].y), int'(cu.mvd[1].x), int'(cu.mvd[1].y)}
      )
    };
    line = {
      line,
      " ",
      join_fields("mv", '{int'(cu.mv[0].x), int'(cu.mv[0].y), int'(cu.mv[1].x), int'(cu.mv[1].y)})
    };
    line = {
      line,
      " ",
      join_fields(
          "intra_flag",
          '{
              int'(cu.prev_intra_flag[0]),
              int'(cu.prev_intra_flag[1]),
              int'(cu.prev_intra_flag[2]),
              int'(cu.prev_intra_flag[3])
          }
      )
    };
    line = {
      line,
      " ",
      join_fields(
          "mpm",
          '{int'(cu.mpm_idx[0]), int'(cu.mpm_idx[1]), int'(cu.mpm_idx[2]), int'(cu.mpm_idx[3])}
      )
    };
    line = {
      line,
      " ",
      join_fields(
          "rem",
          '{int'(cu.rem_mode[0]), int'(cu.rem_mode[1]), int'(cu.rem_mode[2]), int'(cu.rem_mode[3])}
      )
    };
    line = {
      line,
      " ",
      join_fields(
          "luma",
          '{
              int'(cu.luma_mode[0]),
              int'(cu.luma_mode[1]),
              int'(cu.luma_mode[2]),
              int'(cu.luma_mode[3])
          }
      )
    };
    line = {line, " ", join_fields("chroma_syntax", '{int'(cu.chroma_pred_mode)})};
    line = {line, " ", join_fields("chroma_mode", '{int'(cu.chroma_mode)})};
    line = {line, " ", join_fields("root_cbf", '{int'(cu.rqt_root_cbf)})};
    line = {
      line,
      " ",
      join_fields(
          "cbf_luma",
          '{int'(cu.cbf_luma[0]), int'(cu.cbf_luma[1]), int'(cu.cbf_luma[2]), int'(cu.cbf_luma[3])}
      )
    };
    line = {
      line,
      " ",
      join_fields(
          "cbf_cb",
          '{int'(cu.cbf_cb[0]), int'(cu.cbf_cb[1]), int'(cu.cbf_cb[2]), int'(cu.cbf_cb[3])}
      )
    };
    line = {
      line,
      " ",
      join_fields(
          "cbf_cr",
          '{int'(cu.cbf_cr[0]), int'(cu.cbf_cr[1]), int'(cu.cbf_cr[2]), int'(cu.cbf_cr[3])}
      )
    };
    line = {line, " ", join_fields("qpd_coded", '{int'(cu.qp_delta_coded)})};
    line = {line, " ", join_fields("qpd", '{int'(cu.qp_delta)})};
    line = {line, " ", join_fields("qp", '{int'(cu.qp_y)})};
    line = {line, " ", join_fields("guard", '{int'(cu.guard_level)})};
    line = {line, " ", join_fields("frame", '{int'(cu.frame_guard)})};
    return line;
  endfunction

  // Taken apart by hand, because a cast of a signed element select was seen
  // to zero-extend in one simulator
  function automatic int signed_offset(logic [5:0] raw);
    return raw[5] ? int'(raw) - 64 : int'(raw);
  endfunction

  function automatic string format_sao(sao_param_t sao);
    string line = join_fields("sao", '{int'(sao.merge_left), int'(sao.merge_up)});
    for (int c = 0; c < 3; c++) begin
      line = {
        line,
        join_fields(
            "",
            '{
                int'(sao.comp[c].type_idx),
                int'(sao.comp[c].band_pos),
                int'(sao.comp[c].eo_class),
                signed_offset(sao.comp[c].offset[0]),
                signed_offset(sao.comp[c].offset[1]),
                signed_offset(sao.comp[c].offset[2]),
                signed_offset(sao.comp[c].offset[3])
            }
        )
      };
    end
    return line;
  endfunction

  function automatic void write_ctu();
    int count;
    if (!have_ctu) begin
      ctu_record = ctu_syn_i;
      sao_record = sao_param_i;
    end
    count = int'(ctu_record.num_cu);
    trace_lines.push_back($sformatf(
                          "ctu %0d x %0d y %0d split %0d %0d%0d%0d%0d ncu %0d",
                          current_idx,
                          current_idx % cfg.ctu_cols,
                          current_idx / cfg.ctu_cols,
                          int'(ctu_record.split32),
                          int'(ctu_record.split16[0]),
                          int'(ctu_record.split16[1]),
                          int'(ctu_record.split16[2]),
                          int'(ctu_record.split16[3]),
                          count
                          ));
    if (count > MaxCusPerCtu) begin
      tb_error($sformatf("CTU %0d claims %0d CUs", current_idx, count));
      count = MaxCusPerCtu;
    end
    for (int i = 0; i < count; i++)
    trace_lines.push_back(cu_seen[i] ? format_cu(cu_records[i]) : "cu missing");
    trace_lines.push_back(format_sao(sao_record));
  endfunction

  // Record each CU the first time it is read in the slot
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending = 0;
      read_pending = 0;
    end else begin
      if (read_pending && !cu_seen[read_idx]) begin
        cu_records[read_idx] = syn_rd_cu_i;
        cu_seen[read_idx] = 1;
      end
      read_pending = 0;

      if ((slot_start_i || flush_i) && pending) begin
        write_ctu();
        pending = 0;
      end

      // CTUs reach the entropy stage in raster order, one per slot
      if (slot_start_i && token_valid_i) begin
        current_idx = frame_ctus;
        frame_ctus++;
        pending  = 1;
        have_ctu = 0;
        foreach (cu_seen[i]) cu_seen[i] = 0;
      end
      if (pending && syn_rd_valid_i) begin
        if (!have_ctu) begin
          ctu_record = ctu_syn_i;
          sao_record = sao_param_i;
          have_ctu   = 1;
        end
        read_pending = 1;
        read_idx = syn_rd_idx_i;
      end
    end
  end

  // Position count, restarted at every doorbell
  function automatic void start_frame();
    frame_ctus = 0;
  endfunction

  // Index of the last CTU that entered the entropy stage, for the watchdog
  function automatic int last_ctu();
    return frame_ctus - 1;
  endfunction

  // Drop a CTU cut by a soft reset
  function automatic void discard();
    pending = 0;
    read_pending = 0;
  endfunction

endmodule
