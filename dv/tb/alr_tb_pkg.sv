// Shared state of the top-level testbench
package alr_tb_pkg;

  import alr_pkg::*;

  // Memory map, one 16 MB region per buffer
  typedef enum int {
    RegionSrc0Y,
    RegionSrc0C,
    RegionSrc1Y,
    RegionSrc1C,
    RegionRec0Y,
    RegionRec0C,
    RegionRec1Y,
    RegionRec1C,
    RegionMv0,
    RegionMv1,
    RegionRoi,
    RegionRing,
    NumRegions
  } region_e;

  localparam longint unsigned MapBase = 64'h10_0000_0000;
  localparam int unsigned RegionLog2 = 24;

  function automatic longint unsigned region_base(region_e region);
    return MapBase + (longint'(region) << RegionLog2);
  endfunction

  // Test parameters, from plusargs written by the runner
  class tb_config;
    int width = 64;
    int height = 64;
    int conf_right = 0;
    int conf_bottom = 0;
    bit p010 = 0;
    int frames = 2;
    int qp = 32;
    int min_qp = 0;
    int max_qp = 51;
    int qg_depth = 0;
    int rc_mode = 0;
    int rc_frame_bits = 0;
    int rc_ctu_bits = 0;
    int rc_peak_bits = 0;
    bit aq = 0;
    bit roi = 0;
    bit sao = 1;
    bit dbk = 1;
    bit amp = 1;
    bit tmvp = 1;
    int idr_period = 0;
    int refresh_width = 0;
    bit force_idr[int];
    int seed = 1;
    int read_latency_min = 1;
    int read_latency_max = 20;
    int read_rate_beats = 1;
    int read_rate_cycles = 1;
    int resp_delay_max = 4;
    int axis_backpressure = 0;
    bit row_sync = 1;
    int row_pacing = 0;
    int camera_lead = 0;
    bit stream = 1;
    bit ring = 0;
    int ring_size = 65536;
    int ring_poll = 1000;
    bit progress = 0;
    int soft_reset_frame = -1;
    int soft_reset_cycles = 0;
    longint max_cycles = 2000000;
    bit aligned = 1;
    string roi_file = "";
    string source_file = "source.yuv";
    string out_prefix = "rtl";

    // Derived geometry
    int bytes_per_sample;
    int row_bytes;
    int stride;
    int ctu_cols;
    int ctu_rows;
    int mv_stride;

    function void load();
      string list;
      void'($value$plusargs("width=%d", width));
      void'($value$plusargs("height=%d", height));
      void'($value$plusargs("conf_right=%d", conf_right));
      void'($value$plusargs("conf_bottom=%d", conf_bottom));
      void'($value$plusargs("p010=%d", p010));
      void'($value$plusargs("frames=%d", frames));
      void'($value$plusargs("qp=%d", qp));
      void'($value$plusargs("min_qp=%d", min_qp));
      void'($value$plusargs("max_qp=%d", max_qp));
      void'($value$plusargs("qg_depth=%d", qg_depth));
      void'($value$plusargs("rc_mode=%d", rc_mode));
      void'($value$plusargs("rc_frame_bits=%d", rc_frame_bits));
      void'($value$plusargs("rc_ctu_bits=%d", rc_ctu_bits));
      void'($value$plusargs("rc_peak_bits=%d", rc_peak_bits));
      void'($value$plusargs("aq=%d", aq));
      void'($value$plusargs("roi=%d", roi));
      void'($value$plusargs("sao=%d", sao));
      void'($value$plusargs("dbk=%d", dbk));
      void'($value$plusargs("amp=%d", amp));
      void'($value$plusargs("tmvp=%d", tmvp));
      void'($value$plusargs("idr_period=%d", idr_period));
      void'($value$plusargs("refresh_width=%d", refresh_width));
      void'($value$plusargs("seed=%d", seed));
      void'($value$plusargs("read_latency_min=%d", read_latency_min));
      void'($value$plusargs("read_latency_max=%d", read_latency_max));
      void'($value$plusargs("read_rate_beats=%d", read_rate_beats));
      void'($value$plusargs("read_rate_cycles=%d", read_rate_cycles));
      void'($value$plusargs("resp_delay_max=%d", resp_delay_max));
      void'($value$plusargs("axis_backpressure=%d", axis_backpressure));
      void'($value$plusargs("row_sync=%d", row_sync));
      void'($value$plusargs("row_pacing=%d", row_pacing));
      void'($value$plusargs("camera_lead=%d", camera_lead));
      void'($value$plusargs("stream=%d", stream));
      void'($value$plusargs("ring=%d", ring));
      void'($value$plusargs("ring_size=%d", ring_size));
      void'($value$plusargs("ring_poll=%d", ring_poll));
      void'($value$plusargs("progress=%d", progress));
      void'($value$plusargs("soft_reset_frame=%d", soft_reset_frame));
      void'($value$plusargs("soft_reset_cycles=%d", soft_reset_cycles));
      void'($value$plusargs("max_cycles=%d", max_cycles));
      void'($value$plusargs("aligned=%d", aligned));
      void'($value$plusargs("roi_file=%s", roi_file));
      void'($value$plusargs("source=%s", source_file));
      void'($value$plusargs("out=%s", out_prefix));
      if ($value$plusargs("force_idr=%s", list)) parse_frame_list(list);

      bytes_per_sample = p010 ? 2 : 1;
      row_bytes = width * bytes_per_sample;
      stride = ((row_bytes + 63) / 64) * 64 + 64;
      ctu_cols = (width + 31) / 32;
      ctu_rows = (height + 31) / 32;
      mv_stride = ((((width + 15) / 16) * 8 + 15) / 16) * 16;
      if (read_latency_max < 1) read_latency_max = 1;
      if (read_latency_min < 1) read_latency_min = 1;
      if (read_latency_min > read_latency_max) read_latency_min = read_latency_max;
      if (read_rate_cycles < 1) read_rate_cycles = 1;
      if (read_rate_beats < 1 || read_rate_beats > read_rate_cycles)
        read_rate_beats = read_rate_cycles;
      if (resp_delay_max < 0) resp_delay_max = 0;
    endfunction

    // Frame numbers separated by commas
    function void parse_frame_list(string list);
      int value = 0;
      bit have = 0;
      for (int i = 0; i <= list.len(); i++) begin
        if (i < list.len() && list[i] >= "0" && list[i] <= "9") begin
          value = value * 10 + (list[i] - "0");
          have  = 1;
        end else begin
          if (have) force_idr[value] = 1;
          value = 0;
          have  = 0;
        end
      end
    endfunction
  endclass

  // Sparse byte-addressed memory in 16-byte lines
  class tb_memory;
    bit [127:0] data[longint unsigned];
    bit [15:0] written[longint unsigned];
    longint unwritten_reads = 0;
    longint unwritten_by_region[int];
    longint unsigned first_unwritten[int];
    int current_frame = -1;

    // Error ranges: [start, end), read or write, frame (-1 for every frame)
    longint unsigned err_start[$];
    longint unsigned err_end[$];
    bit err_read[$];
    bit err_write[$];
    bit err_decode[$];
    int err_frame[$];
    int err_hits_read[int];
    int err_hits_write[int];
    int err_hits_ring[int];

    // Write windows: base, stride, row bytes, rows and group. A window of a group other than
    // the active one takes no write, so a picture may write only the buffers it selects.
    longint unsigned win_base[$];
    longint unsigned win_stride[$];
    longint unsigned win_row_bytes[$];
    longint unsigned win_rows[$];
    int win_group[$];
    int active_group = -1;

    function void write_byte(longint unsigned addr, byte unsigned value);
      longint unsigned line = addr >> 4;
      int lane = int'(addr & 15);
      bit [127:0] word = data.exists(line) ? data[line] : '0;
      word[lane*8+:8] = value;
      data[line] = word;
      written[line] = (written.exists(line) ? written[line] : 16'h0) | (16'h1 << lane);
    endfunction

    function byte unsigned read_byte(longint unsigned addr);
      longint unsigned line = addr >> 4;
      int lane = int'(addr & 15);
      if (written.exists(line) && written[line][lane]) return data[line][lane*8+:8];
      return fill_byte(addr);
    endfunction

    // Fixed pattern for bytes never written, so a stale read is repeatable
    function byte unsigned fill_byte(longint unsigned addr);
      return byte'((addr * 32'h9E37_79B1) >> 13);
    endfunction

    function bit [127:0] read_line(longint unsigned line);
      bit [127:0] word;
      bit [ 15:0] mask = written.exists(line) ? written[line] : 16'h0;
      if (mask != 16'hFFFF) begin
        int region = int'(((line << 4) - MapBase) >> RegionLog2);
        unwritten_reads++;
        if (!unwritten_by_region.exists(region)) begin
          unwritten_by_region[region] = 0;
          first_unwritten[region] = line << 4;
        end
        unwritten_by_region[region]++;
      end
      for (int lane = 0; lane < 16; lane++)
      word[lane*8+:8] = mask[lane] ? data[line][lane*8+:8] : fill_byte((line << 4) + lane);
      return word;
    endfunction

    function void write_line(longint unsigned line, bit [127:0] value, bit [15:0] strb);
      for (int lane = 0; lane < 16; lane++)
      if (strb[lane]) write_byte((line << 4) + lane, value[lane*8+:8]);
    endfunction

    // Forget a buffer, so bytes the next frame leaves unwritten show up
    function void invalidate(longint unsigned base, longint unsigned length);
      longint unsigned line = (base >> 4) - 1;
      longint unsigned last = (base + length - 1) >> 4;
      longint unsigned victims[$];
      while (written.next(line) && line <= last) victims.push_back(line);
      foreach (victims[i]) begin
        written.delete(victims[i]);
        data.delete(victims[i]);
      end
    endfunction

    function bit is_written(longint unsigned addr);
      longint unsigned line = addr >> 4;
      return written.exists(line) && written[line][addr&15];
    endfunction

    function void add_error(longint unsigned start, longint unsigned length, bit rd, bit wr,
                            bit decode, int frame);
      err_start.push_back(start);
      err_end.push_back(start + length);
      err_read.push_back(rd);
      err_write.push_back(wr);
      err_decode.push_back(decode);
      err_frame.push_back(frame);
    endfunction

    // Response of a 16-byte line: SLVERR or DECERR when any byte lies in an active error range
    function logic [1:0] error_response(longint unsigned line, bit wr);
      longint unsigned first = line << 4;
      for (int i = 0; i < err_start.size(); i++) begin
        if (err_frame[i] >= 0 && err_frame[i] != current_frame) continue;
        if (wr ? !err_write[i] : !err_read[i]) continue;
        if (first < err_end[i] && first + 16 > err_start[i]) begin
          if (wr) err_hits_write[current_frame]++;
          else err_hits_read[current_frame]++;
          if (wr && ((first - MapBase) >> RegionLog2) == longint'(RegionRing))
            err_hits_ring[current_frame]++;
          return err_decode[i] ? AxiRespDecErr : AxiRespSlvErr;
        end
      end
      return AxiRespOkay;
    endfunction

    function void add_window(longint unsigned base, longint unsigned stride,
                             longint unsigned row_bytes, longint unsigned rows, int group = -1);
      win_group.push_back(group);
      win_base.push_back(base);
      win_stride.push_back(stride);
      win_row_bytes.push_back(row_bytes);
      win_rows.push_back(rows);
    endfunction

    // Returns the strobed bytes of a write beat that fall outside every window
    function bit [15:0] outside_windows(longint unsigned line, bit [15:0] strb);
      bit [15:0] outside = strb;
      for (int lane = 0; lane < 16; lane++) begin
        longint unsigned addr = (line << 4) + lane;
        if (!strb[lane]) continue;
        for (int i = 0; i < win_base.size(); i++) begin
          if (active_group >= 0 && win_group[i] >= 0 && win_group[i] != active_group) continue;
          if (addr >= win_base[i] && addr < win_base[i] + win_stride[i] * win_rows[i] &&
              (addr - win_base[i]) % win_stride[i] < win_row_bytes[i]) begin
            outside[lane] = 1'b0;
            break;
          end
        end
      end
      return outside;
    endfunction
  endclass

  // One NAL unit seen on the stream
  typedef struct {
    int unsigned start;
    int unsigned length;
    int          nal_type;
    bit          first_slice;
    bit          tuser;
    longint      end_cycle;
    bit          cut;
  } nal_info_t;

  tb_config cfg;
  tb_memory memory;
  longint cycle = 0;
  int error_count = 0;

  // Stream and trace collected by the sink and the probe
  byte unsigned stream_bytes[$];
  nal_info_t nals[$];
  string trace_lines[$];
  longint row_pulse_cycle[int];
  int src_lines_ready[2] = '{0, 0};

  function automatic void tb_error(string message);
    error_count++;
    $display("[%0d] ERROR: %s", cycle, message);
  endfunction

  function automatic void tb_note(string message);
    $display("[%0d] %s", cycle, message);
  endfunction

endpackage
