// Camera model: writes source frames into memory and paces the row-ready pulses
module alr_tb_source
  import alr_tb_pkg::*;
(
    input  logic clk_i,
    output logic src_frame_start_o,
    output logic src_row_ready_o
);

  localparam int unsigned CtuLines = 32;

  int fd = 0;
  int frame_bytes;

  initial begin
    src_frame_start_o = 1'b0;
    src_row_ready_o   = 1'b0;
  end

  function automatic bit open_source();
    if (fd != 0) return 1;
    fd = $fopen(cfg.source_file, "rb");
    frame_bytes = cfg.row_bytes * cfg.height * 3 / 2;
    if (fd == 0) tb_error($sformatf("cannot open source %s", cfg.source_file));
    return fd != 0;
  endfunction

  // Copy picture lines [first, first + count) of one plane from the file into memory
  function automatic void copy_lines(int index, longint unsigned file_offset, longint unsigned base,
                                     int first, int count);
    for (int line = first; line < first + count; line++) begin
      longint unsigned addr = base + longint'(line) * cfg.stride;
      if ($fseek(fd, file_offset + longint'(line) * cfg.row_bytes, 0) != 0) begin
        tb_error($sformatf("source frame %0d is missing from %s", index, cfg.source_file));
        return;
      end
      for (int i = 0; i < cfg.row_bytes; i++) begin
        int value = $fgetc(fd);
        if (value < 0) begin
          tb_error($sformatf("source frame %0d is short in %s", index, cfg.source_file));
          return;
        end
        memory.write_byte(addr + i, byte'(value));
      end
    end
  endfunction

  function automatic void write_row(int index, int buffer, int row);
    longint unsigned frame_offset = longint'(index) * frame_bytes;
    region_e luma = buffer ? RegionSrc1Y : RegionSrc0Y;
    region_e chroma = buffer ? RegionSrc1C : RegionSrc0C;
    int first = row * CtuLines;
    int count = (cfg.height - first < CtuLines) ? cfg.height - first : CtuLines;
    copy_lines(index, frame_offset, region_base(luma), first, count);
    copy_lines(index, frame_offset + longint'(cfg.row_bytes) * cfg.height, region_base(chroma),
               first / 2, count / 2);
  endfunction

  task automatic pulse_frame_start();
    @(posedge clk_i);
    src_frame_start_o <= 1'b1;
    @(posedge clk_i);
    src_frame_start_o <= 1'b0;
  endtask

  task automatic pulse_row_ready();
    @(posedge clk_i);
    src_row_ready_o <= 1'b1;
    @(posedge clk_i);
    src_row_ready_o <= 1'b0;
  endtask

  task automatic pulse_row_ready_and_frame_start();
    @(posedge clk_i);
    src_row_ready_o   <= 1'b1;
    src_frame_start_o <= 1'b1;
    @(posedge clk_i);
    src_row_ready_o   <= 1'b0;
    src_frame_start_o <= 1'b0;
  endtask

  // Rows of one source frame as paced. With `lead` set, the last row pulse comes in the same
  // cycle as the frame start of the next source frame. The pulse cycle of each row is kept for
  // the latency check.
  task automatic run_rows(input int index, input int buffer, input int camera_frame,
                          input bit lead);
    for (int row = 0; row < cfg.ctu_rows; row++) begin
      int lines = (cfg.height - row * CtuLines < CtuLines) ? cfg.height - row * CtuLines : CtuLines;
      if (cfg.row_pacing > 0) repeat (cfg.row_pacing * lines / CtuLines) @(posedge clk_i);
      write_row(index, buffer, row);
      src_lines_ready[buffer] = row * CtuLines + lines;
      if (lead && row == cfg.ctu_rows - 1) begin
        src_lines_ready[!buffer] = 0;
        pulse_row_ready_and_frame_start();
      end else begin
        pulse_row_ready();
      end
      row_pulse_cycle[camera_frame*64+row] = cycle;
    end
  endtask

  // One camera frame: source frame `index` into buffer `buffer`. With `lead` set the camera
  // goes straight on with source frame `next` in the other buffer.
  task automatic run_frame(input int index, input int buffer, input int camera_frame,
                           input bit lead, input int next);
    if (!open_source()) return;
    src_lines_ready[buffer] = 0;
    pulse_frame_start();
    run_rows(index, buffer, camera_frame, lead);
    if (lead) run_rows(next, !buffer, camera_frame + 1, 0);
  endtask

endmodule
