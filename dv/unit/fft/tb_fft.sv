// Unit testbench of lh_fft with stand-ins for the ring, the scheduler and lh_of.

module tb_fft;
  import lh_pkg::*;
  import lh_fft_arith_pkg::lh_fft_tag_t;

  localparam int unsigned MaxPass = 160;
  localparam int unsigned MaxEvent = 40;
  localparam int unsigned MaxFlush = 40;
  localparam int unsigned MaxItems = MaxPass * NumBins;
  localparam int unsigned PreReadMin = 130;
  localparam int unsigned PreReadMax = 260;
  localparam longint unsigned OfLatency = 6;  // xbin beat to its product
  localparam longint unsigned RefineCycles = 1100;  // last inverse output to the lh_of result
  localparam longint unsigned ResetCycles = 4;
  localparam longint unsigned StopWait = 12000;  // cycles a forced stop lasts before its flush
  localparam longint unsigned VerdictLimit = 40;  // last inverse output to its verdict
  localparam longint unsigned Timeout = 1_000_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic flush = 1'b0;
  logic unit_flush = 1'b0;  // the flush inside the units, one cycle after flush
  always #5 clk = ~clk;
  always @(posedge clk) unit_flush <= flush;

  // DUT
  logic win_valid;
  logic win_ready;
  lh_win_beat_t win;
  logic xbin_valid;
  logic xbin_ready;
  lh_xbin_t xbin;
  logic ybin_valid;
  logic ybin_ready;
  lh_ybin_t ybin;
  logic ysmp_valid;
  lh_ysmp_t ysmp;
  logic chk_valid;
  lh_fft_chk_t chk;

  lh_fft dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .flush_i(flush),
      .win_valid_i(win_valid),
      .win_ready_o(win_ready),
      .win_i(win),
      .xbin_valid_o(xbin_valid),
      .xbin_ready_i(xbin_ready),
      .xbin_o(xbin),
      .ybin_valid_i(ybin_valid),
      .ybin_ready_o(ybin_ready),
      .ybin_i(ybin),
      .ysmp_valid_o(ysmp_valid),
      .ysmp_o(ysmp),
      .chk_valid_o(chk_valid),
      .chk_o(chk)
  );

  // CASES
  int n_pass, n_event, n_hset;
  longint unsigned reset_cycle;  // cycle of the reset in mid-traffic, 0 for none
  int event_passes[MaxEvent];
  int event_gap[MaxEvent];
  int event_first[MaxEvent];
  int pass_hsel[MaxPass];
  int pass_burst[MaxPass];  // cycles the filter holds one bin of the pass
  int pass_burst_bin[MaxPass];  // that bin's place in pair order
  int pass_pre_read[MaxPass];  // fixed pre-read time, 0 for a random one
  int x_even[MaxPass][FftN];
  int x_odd[MaxPass][FftN];
  int h_exp[2];
  int h_re[2][NumBins];
  int h_im[2][NumBins];
  int n_flush;
  int flush_pass[MaxFlush];  // pass whose progress triggers the flush
  int flush_phase[MaxFlush];  // see FLUSH STAND-IN
  int flush_offset[MaxFlush];
  int flush_delay[MaxFlush];  // cycles from the trigger to the action
  int flush_stop[MaxFlush];  // register upset, 0 for none
  int flush_on[MaxFlush];  // the action ends with a flush
  int flush_line[MaxFlush];  // RAM flips: delay line, word age, bit and direction
  int flush_age[MaxFlush];
  int flush_bit[MaxFlush];
  int flush_inv[MaxFlush];
  int errors = 0;

  task automatic load_cases();
    int fd, code, first;
    fd = $fopen("cases.txt", "r");
    if (fd == 0) $fatal(1, "cases.txt missing");
    code  = $fscanf(fd, "%d %d %d", n_pass, n_event, reset_cycle);
    first = 0;
    for (int e = 0; e < n_event; e++) begin
      code = $fscanf(fd, "%d %d", event_passes[e], event_gap[e]);
      event_first[e] = first;
      first += event_passes[e];
    end
    code = $fscanf(fd, "%d", n_hset);
    for (int s = 0; s < n_hset; s++) begin
      code = $fscanf(fd, "%d", h_exp[s]);
      for (int k = 0; k < NumBins; k++) code = $fscanf(fd, "%d %d", h_re[s][k], h_im[s][k]);
    end
    for (int p = 0; p < n_pass; p++) begin
      code = $fscanf(fd, "%d %d %d %d", pass_hsel[p], pass_burst[p], pass_burst_bin[p],
                     pass_pre_read[p]);
      for (int m = 0; m < FftN; m++) code = $fscanf(fd, "%d %d", x_even[p][m], x_odd[p][m]);
    end
    if (code != 2 || first != n_pass) $fatal(1, "cases.txt malformed");
    code = $fscanf(fd, "%d", n_flush);
    for (int f = 0; f < n_flush; f++) begin
      code = $fscanf(
          fd,
          "%d %d %d %d %d %d %d %d %d %d",
          flush_pass[f],
          flush_phase[f],
          flush_offset[f],
          flush_delay[f],
          flush_stop[f],
          flush_on[f],
          flush_line[f],
          flush_age[f],
          flush_bit[f],
          flush_inv[f]
      );
    end
    $fclose(fd);
    if (code != 10 && n_flush != 0) $fatal(1, "cases.txt malformed");
  endtask

  // Every state that feeds a DUT input changes by nonblocking assignment, so the DUT and the
  // stand-ins sample the same values at a clock edge.
  longint unsigned cycle = 0;
  logic mid_reset = 1'b0;  // the reset in mid-traffic is under way
  logic drop;  // a reset in mid-traffic or a flush drops every unfinished pass
  always @(posedge clk) cycle <= cycle + 1;

  assign drop = (!rst_n && mid_reset) || unit_flush;

  // FLUSH TRIGGERS
  // Set by the stand-ins when the armed flush's pass reaches its phase, cleared by the driver.
  int armed = -1;
  longint unsigned trigger_cycle = 0;

  function automatic bit armed_at(int p, int phase, int offset);
    return armed >= 0 && trigger_cycle == 0 && flush_pass[armed] == p &&
        flush_phase[armed] == phase && flush_offset[armed] == offset;
  endfunction

  // SCHEDULER AND RING STAND-IN
  // A command is taken when the pre-read slot is free. The pre-read takes 130 to 260 cycles,
  // and the window streams as soon as the stream slot is free and lh_fft takes it. After the
  // reset in mid-traffic or a flush every unfinished pass is dropped and the next window is
  // offered in the first cycle after it.
  longint unsigned cmd_cycle[MaxPass];
  longint unsigned first_beat_cycle[MaxPass];
  longint unsigned last_x_cycle[MaxPass];
  longint unsigned last_y_cycle[MaxPass];
  bit aborted[MaxPass];
  int next_cmd = 0;
  int cur_event = 0;
  longint unsigned event_ready_cycle = 0;
  int pre_pass = -1;
  longint unsigned pre_done_cycle = 0;
  int stream_pass = -1;
  int beat = 0;
  int restart_pass = 0;  // first pass commanded after the reset or flush
  int y_frame = 0;  // pass of the inverse output
  int y_count = 0;
  bit verdict_due[MaxPass];
  bit [1:0] want_fail[MaxPass];  // bit 0 the forward verdict must fail, bit 1 the inverse
  bit upset_pass[MaxPass];  // a covered register was upset, so its data is not compared
  bit restarted = 1'b0;
  int done_passes = 0;  // passes whose inverse output is complete

  always_comb begin
    win_valid = (stream_pass >= 0);
    win = '0;
    if (stream_pass >= 0) begin
      win.id = PassIdW'(stream_pass);
      win.last = (beat == FftN - 1);
      win.x_even = DiffW'(x_even[stream_pass][beat]);
      win.x_odd = DiffW'(x_odd[stream_pass][beat]);
    end
  end

  always @(posedge clk) begin
    int stream_next, beat_next;
    stream_next = stream_pass;
    beat_next   = beat;
    if (drop && !restarted) begin
      restarted = 1'b1;
      for (int p = done_passes; p < next_cmd; p++) aborted[p] = 1'b1;
      pre_pass = -1;
      restart_pass = next_cmd;
      stream_next = -1;
      beat_next = 0;
      if (next_cmd < n_pass) begin
        stream_next = next_cmd;
        cmd_cycle[next_cmd] = cycle + (unit_flush ? longint'(FlushCycles) : ResetCycles);
        next_cmd++;
        if (next_cmd == event_first[cur_event] + event_passes[cur_event]) begin
          cur_event++;
          if (cur_event < n_event) event_ready_cycle = cycle + longint'(event_gap[cur_event]);
        end
      end
    end else if (rst_n && !unit_flush) begin
      restarted = 1'b0;
      if (win_valid && win_ready) begin
        if (armed_at(stream_pass, 0, beat)) trigger_cycle = cycle;
        if (beat == 0) first_beat_cycle[stream_pass] = cycle;
        if (beat == FftN - 1) begin
          stream_next = -1;
          beat_next   = 0;
        end else begin
          beat_next = beat + 1;
        end
      end
      if (stream_next < 0 && pre_pass >= 0 && cycle >= pre_done_cycle) begin
        stream_next = pre_pass;
        pre_pass = -1;
      end
      if (pre_pass < 0 && next_cmd < n_pass && cycle >= event_ready_cycle) begin
        pre_pass = next_cmd;
        pre_done_cycle = cycle + longint'($urandom_range(PreReadMax, PreReadMin));
        if (pass_pre_read[next_cmd] != 0)
          pre_done_cycle = cycle + longint'(pass_pre_read[next_cmd]);
        cmd_cycle[next_cmd] = cycle;
        next_cmd++;
        if (next_cmd == event_first[cur_event] + event_passes[cur_event]) begin
          cur_event++;
          if (cur_event < n_event) event_ready_cycle = cycle + longint'(event_gap[cur_event]);
        end
      end
    end
    stream_pass <= stream_next;
    beat <= beat_next;
  end

  // FILTER STAND-IN
  // Products leave OfLatency cycles after their X beat. The filter holds the first bin of a
  // pass until the check buffer of the pass two earlier is free, 1,100 cycles after that
  // pass's last inverse output, holds one bin for the pass's burst from the cycle it is
  // offered, and drops ready at random in one cycle out of sixteen.
  lh_ybin_t y_beat[MaxItems];
  int y_pass[MaxItems];
  longint unsigned y_due[MaxItems];
  int y_head = 0;
  int y_tail = 0;
  int x_frame = 0;
  int x_bin_count = 0;
  longint unsigned burst_end = 0;
  logic buffer_free;
  logic burst_free;
  logic random_ready = 1'b0;
  int stall_count = 0;
  int stall_max = 0;
  int x_fd, y_fd, v_fd, flip_fd;

  function automatic longint rhe16(input longint v);
    longint f, r;
    f = v >>> 16;
    r = v - (f <<< 16);
    if (r > 32768 || (r == 32768 && f[0])) f++;
    return f;
  endfunction

  function automatic int expected_bin(input int slot);
    if (slot % 2 == 0) return slot / 2;
    return FftN - (slot - 1) / 2;
  endfunction

  assign buffer_free = (x_bin_count != 0) || (x_frame < restart_pass + 2) ||
      (last_y_cycle[x_frame-2] != 0 && cycle >= last_y_cycle[x_frame-2] + RefineCycles);
  assign burst_free = (x_bin_count != pass_burst_bin[x_frame]) ||
      (burst_end != 0 && cycle >= burst_end);
  assign xbin_ready = rst_n && buffer_free && burst_free && random_ready;

  always @(posedge clk) begin
    random_ready <= ($urandom_range(15, 0) != 0);
    if (rst_n && xbin_valid && x_bin_count == pass_burst_bin[x_frame] && burst_end == 0) begin
      burst_end <= cycle + longint'(pass_burst[x_frame]);
    end else if (x_bin_count != pass_burst_bin[x_frame]) begin
      burst_end <= 0;
    end
    if (drop) begin
      stall_count = 0;
    end else if (rst_n && xbin_valid) begin
      if (!xbin_ready) begin
        stall_count++;
      end else if (x_bin_count == NumBins - 1) begin
        if (stall_count > stall_max) stall_max = stall_count;
        stall_count = 0;
      end
    end
  end

  always @(posedge clk) begin
    if (drop) begin
      x_frame <= restart_pass;
      x_bin_count <= 0;
    end else if (rst_n && xbin_valid && xbin_ready) begin
      longint xr, xi, hr, hi;
      int s, k;
      if (armed_at(x_frame, 4, x_bin_count)) trigger_cycle = cycle;
      k = int'(xbin.bin);
      s = pass_hsel[x_frame];
      if (k != expected_bin(x_bin_count)) begin
        $error("pass %0d: bin %0d where %0d was due", x_frame, k, expected_bin(x_bin_count));
        errors++;
      end
      if (xbin.id != PassIdW'(x_frame) || xbin.last != (x_bin_count == NumBins - 1)) begin
        $error("pass %0d: xbin id or last wrong at bin %0d", x_frame, k);
        errors++;
      end
      $fdisplay(x_fd, "%0d %0d %0d %0d %0d", x_frame, k, int'($signed(xbin.re)), int'($signed
                (xbin.im)), int'($signed(xbin.exp)));

      xr = longint'(xbin.re);
      xi = longint'(xbin.im);
      hr = (k == 0) ? 0 : longint'(h_re[s][k]);
      hi = (k == 0) ? 0 : longint'(h_im[s][k]);
      y_beat[y_tail].id = xbin.id;
      y_beat[y_tail].last = xbin.last;
      y_beat[y_tail].bin = xbin.bin;
      y_beat[y_tail].re = YW'(rhe16(xr * hr - xi * hi));
      y_beat[y_tail].im = YW'(rhe16(xr * hi + xi * hr));
      y_beat[y_tail].exp = ExpW'(int'(xbin.exp) + h_exp[s] + 16);
      y_due[y_tail] = cycle + OfLatency;
      y_pass[y_tail] = x_frame;
      y_tail++;

      if (x_bin_count == NumBins - 1) begin
        last_x_cycle[x_frame] = cycle;
        x_bin_count <= 0;
        x_frame <= x_frame + 1;
      end else begin
        x_bin_count <= x_bin_count + 1;
      end
    end
  end

  // A product pushed in this cycle is due later, so the push cannot change ybin at the edge.
  assign ybin_valid = (y_head != y_tail) && (cycle >= y_due[y_head]);
  assign ybin = (y_head != y_tail) ? y_beat[y_head] : '0;

  int y_taken = 0;  // products of the current inverse fill taken

  always @(posedge clk) begin
    if (drop) begin
      y_head  <= y_tail;
      y_taken <= 0;
    end else if (rst_n && ybin_valid && ybin_ready) begin
      if (armed_at(y_pass[y_head], 3, y_taken)) trigger_cycle = cycle;
      y_head  <= y_head + 1;
      y_taken <= ybin.last ? 0 : y_taken + 1;
    end
  end

  // INVERSE OUTPUT MONITOR

  function automatic int bitrev10(input int p);
    int r = 0;
    for (int b = 0; b < FftLogN; b++) if (p[b]) r |= 1 << (FftLogN - 1 - b);
    return r;
  endfunction

  always @(posedge clk) begin
    if (drop) begin
      y_frame = restart_pass;
      y_count = 0;
    end else if (rst_n && ysmp_valid) begin
      if (armed_at(y_frame, 1, y_count)) trigger_cycle = cycle;
      if (armed >= 0 && trigger_cycle == 0 && flush_pass[armed] == y_frame &&
          flush_phase[armed] == 2 && y_count == FftN - 1) begin
        trigger_cycle = cycle;
      end
      if (int'(ysmp.idx) != bitrev10(
              y_count
          ) || ysmp.id != PassIdW'(y_frame) || ysmp.last != (y_count == FftN - 1)) begin
        $error("pass %0d: ysmp %0d has idx %0d id %0d last %0d", y_frame, y_count, ysmp.idx,
               ysmp.id, ysmp.last);
        errors++;
      end
      $fdisplay(y_fd, "%0d %0d %0d %0d %0d", y_frame, int'(ysmp.idx), int'($signed(ysmp.y_even)),
                int'($signed(ysmp.y_odd)), int'($signed(ysmp.exp)));
      if (y_count == FftN - 1) begin
        last_y_cycle[y_frame] <= cycle;
        verdict_due[y_frame] = 1'b1;
        y_count = 0;
        y_frame++;
        done_passes = y_frame;
      end else begin
        y_count++;
      end
    end
  end

  // VERDICT MONITOR
  // Every pass whose inverse output is complete gets one clean verdict, in pass order, within
  // VerdictLimit cycles. A reset or flush before it leaves drops it.
  int verdict_next = 0;  // oldest pass that may still get a verdict
  int verdicts = 0;
  int dropped_verdicts = 0;

  always @(posedge clk) begin
    while (verdict_next < MaxPass && verdict_next < y_frame && !verdict_due[verdict_next])
    verdict_next++;
    if (drop) begin
      for (int p = verdict_next; p < y_frame; p++) begin
        if (verdict_due[p]) dropped_verdicts++;
        verdict_due[p] = 1'b0;
      end
    end else if (rst_n && chk_valid) begin
      if (verdict_next >= y_frame || !verdict_due[verdict_next]) begin
        $error("verdict id %0d with no pass waiting for one", chk.id);
        errors++;
      end else begin
        $fdisplay(v_fd, "%0d %0d %0d", verdict_next, chk.fwd_fail, chk.inv_fail);
        if (chk.id != PassIdW'(verdict_next) ||
            (want_fail[verdict_next] == '0 && (chk.fwd_fail || chk.inv_fail)) ||
            (want_fail[verdict_next][0] && !chk.fwd_fail) ||
            (want_fail[verdict_next][1] && !chk.inv_fail)) begin
          $error("pass %0d: verdict id %0d fwd %0d inv %0d", verdict_next, chk.id, chk.fwd_fail,
                 chk.inv_fail);
          errors++;
        end
        if (cycle > last_y_cycle[verdict_next] + VerdictLimit) begin
          $error("pass %0d: verdict %0d cycles after its last output", verdict_next,
                 cycle - last_y_cycle[verdict_next]);
          errors++;
        end
        verdict_due[verdict_next] = 1'b0;
        verdicts++;
      end
    end else if (rst_n && verdict_next < y_frame && verdict_due[verdict_next] &&
                 last_y_cycle[verdict_next] != 0 &&
                 cycle > last_y_cycle[verdict_next] + VerdictLimit) begin
      $error("pass %0d: no verdict", verdict_next);
      errors++;
      verdict_due[verdict_next] = 1'b0;
    end
  end

  // REORDER RELEASE SLACK
  // Cycles between the split's release of a reorder buffer and the first write of the next
  // frame into it.
  longint unsigned release_cycle[2] = '{0, 0};
  longint slack_min = 1 << 30;
  int buffer_wait = 0;  // cycles a window waited only for a reorder buffer

  always @(posedge clk) begin
    if (rst_n) begin
      if (dut.u_input.buffer_wait) buffer_wait++;
      if (dut.u_split.split_done) release_cycle[dut.u_split.rd_buffer_q] = cycle;
      if (dut.u_split.wr_valid && dut.u_split.wr_tag_i.idx == '0 &&
          release_cycle[dut.u_split.wr_buffer_q] != 0) begin
        if (longint'(cycle - release_cycle[dut.u_split.wr_buffer_q]) < slack_min) begin
          slack_min = longint'(cycle - release_cycle[dut.u_split.wr_buffer_q]);
        end
      end
    end else begin
      release_cycle = '{0, 0};
    end
  end

  // QUIET PORTS IN RESET AND FLUSH
  always @(posedge clk) begin
    if (!rst_n && cycle > 1 && (win_ready || ybin_ready || xbin_valid || ysmp_valid)) begin
      $error("a port is active in reset");
      errors++;
    end
    if (rst_n && unit_flush && (win_ready || ybin_ready || xbin_valid || ysmp_valid || chk_valid)) begin
      $error("a port is active in a flush");
      errors++;
    end
  end

  // FLUSH STAND-IN
  // Phases: 0 window beat, 1 inverse output, 2 cycles after the last inverse output (the
  // verdict), 3 product beat, 4 X bin, 5 inverse sample entering the pipeline, 6 sample
  // entering the delay line of a RAM flip, each counted from 0 within the pass. Upsets 1 to 4
  // stop the pipeline: the bit is inverted with the assertions off, and StopWait cycles later
  // the flush follows, as the scheduler would send it. Upsets 5 to 9 hit registers that the
  // self-checks cover, without a flush, and the pass's verdict must fail. Upset 10 flips a bit
  // of a delay-line RAM word (see RAM FLIPS).
  int stop_progress[MaxFlush];  // passes completed while the stop lasted

  always @(posedge clk) begin
    if (rst_n && !flush && dut.u_isplit.out_tag_o.valid &&
        dut.u_isplit.out_tag_o.id == PassIdW'(flush_pass[armed >= 0 ? armed : 0]) &&
        armed_at(
            flush_pass[armed>=0?armed : 0], 5, int'(dut.u_isplit.out_tag_o.idx)
        )) begin
      trigger_cycle = cycle;
    end
  end

  // RAM FLIPS
  // The tag of the sample in every word of the six macro lines is kept as it is written. A
  // flip of a word that is still to be read and holds a valid sample must fail the verdict of
  // that sample's pass and direction. Any other flip must leave its pass exact and clean.
  localparam int unsigned RamLines = 6;
  localparam int unsigned RamDepthMax = 512;
  localparam int unsigned RamDepth[RamLines] = '{512, 256, 256, 128, 64, 64};

  lh_fft_tag_t line_in_tag[RamLines];
  int unsigned line_ptr[RamLines];
  lh_fft_tag_t word_tag[RamLines][RamDepthMax];

  assign line_in_tag[0] = dut.u_pipe.g_pair[0].u_pair.u_bf1.u_line.in_tag_i;
  assign line_in_tag[1] = dut.u_pipe.g_pair[0].u_pair.u_bf2.u_line.in_tag_i;
  assign line_in_tag[2] = dut.u_pipe.g_pair[0].u_pair.u_norm.u_line.in_tag_i;
  assign line_in_tag[3] = dut.u_pipe.g_pair[1].u_pair.u_bf1.u_line.in_tag_i;
  assign line_in_tag[4] = dut.u_pipe.g_pair[1].u_pair.u_bf2.u_line.in_tag_i;
  assign line_in_tag[5] = dut.u_pipe.g_pair[1].u_pair.u_norm.u_line.in_tag_i;
  assign line_ptr[0] = int'(dut.u_pipe.g_pair[0].u_pair.u_bf1.u_line.g_ram.ptr_q);
  assign line_ptr[1] = int'(dut.u_pipe.g_pair[0].u_pair.u_bf2.u_line.g_ram.ptr_q);
  assign line_ptr[2] = int'(dut.u_pipe.g_pair[0].u_pair.u_norm.u_line.g_ram.ptr_q);
  assign line_ptr[3] = int'(dut.u_pipe.g_pair[1].u_pair.u_bf1.u_line.g_ram.ptr_q);
  assign line_ptr[4] = int'(dut.u_pipe.g_pair[1].u_pair.u_bf2.u_line.g_ram.ptr_q);
  assign line_ptr[5] = int'(dut.u_pipe.g_pair[1].u_pair.u_norm.u_line.g_ram.ptr_q);

  always @(posedge clk) begin
    for (int l = 0; l < RamLines; l++) word_tag[l][line_ptr[l]] <= line_in_tag[l];
  end

  always @(posedge clk) begin
    lh_fft_tag_t tag;
    if (armed >= 0 && rst_n && !flush && flush_phase[armed] == 6) begin
      tag = line_in_tag[flush_line[armed]];
      if (tag.valid && tag.inv == flush_inv[armed][0] && tag.id == PassIdW'(flush_pass[armed]) &&
          armed_at(
              flush_pass[armed], 6, int'(tag.idx)
          )) begin
        trigger_cycle = cycle;
      end
    end
  end

  task automatic flip_word(input int l, input int unsigned word, input int unsigned b);
    unique case (l)
      0: dut.u_pipe.g_pair[0].u_pair.u_bf1.u_line.g_ram.u_ram.u_model.flip_bit(word, b);
      1: dut.u_pipe.g_pair[0].u_pair.u_bf2.u_line.g_ram.u_ram.u_model.flip_bit(word, b);
      2: dut.u_pipe.g_pair[0].u_pair.u_norm.u_line.g_ram.u_ram.u_model.flip_bit(word, b);
      3: dut.u_pipe.g_pair[1].u_pair.u_bf1.u_line.g_ram.u_ram.u_model.flip_bit(word, b);
      4: dut.u_pipe.g_pair[1].u_pair.u_bf2.u_line.g_ram.u_ram.u_model.flip_bit(word, b);
      default: dut.u_pipe.g_pair[1].u_pair.u_norm.u_line.g_ram.u_ram.u_model.flip_bit(word, b);
    endcase
  endtask

  // A word written age cycles ago is read within Depth - 2 - age cycles, and the two older
  // words are already read and wait to be written.
  task automatic ram_flip(input int f, input int p);
    int l;
    int unsigned depth, word;
    bit live;
    lh_fft_tag_t tag;
    l = flush_line[f];
    depth = RamDepth[l];
    word = (line_ptr[l] + depth - int'(flush_age[f])) % depth;
    live = flush_age[f] >= 1 && flush_age[f] <= int'(depth) - 2;
    tag = word_tag[l][word];
    if (live && tag.valid) begin
      if (tag.id != PassIdW'(p) || tag.inv != flush_inv[f][0]) begin
        $error("RAM flip %0d holds a sample of id %0d inv %0d, not of pass %0d", f, tag.id,
               tag.inv, p);
        errors++;
      end
      want_fail[p][tag.inv] = 1'b1;
      upset_pass[p] = 1'b1;
    end
    flip_word(l, word, flush_bit[f]);
    $fdisplay(flip_fd, "%0d %0d %0d %0d %0d %0d %0d %0d %0d", p, l, word, flush_age[f],
              flush_bit[f], live, tag.valid, tag.inv, tag.idx);
  endtask

  task automatic clear_lowest(inout logic [15:0] value);
    for (int b = 0; b < 16; b++) begin
      if (value[b]) begin
        value[b] = 1'b0;
        return;
      end
    end
    value[0] = 1'b1;
  endtask

  task automatic upset(input int kind, input int p);
    logic [15:0] now;
    unique case (kind)
      1:
      dut.u_pipe.g_pair[0].u_pair.u_bf1.out_tag_q[1] =
          !dut.u_pipe.g_pair[0].u_pair.u_bf1.out_tag_q[1];
      2: begin
        // Clearing a set bit makes the fill wait for beats that never come.
        for (int b = FftLogN; b >= 3; b--) begin
          if (dut.u_isplit.written_q[b]) begin
            dut.u_isplit.written_q[b] = 1'b0;
            break;
          end
        end
      end
      3: dut.u_isplit.beat_q[2] = !dut.u_isplit.beat_q[2];
      4: begin
        // Setting bit 7 while a run is due within 128 cycles makes the counter jump past it,
        // so the run leaves 896 cycles late.
        while (dut.u_pipe.g_pair[0].u_pair.u_bf1.u_line.g_track.count_q == '0 ||
               dut.u_pipe.g_pair[0].u_pair.u_bf1.u_line.g_track.now_q[7] ||
               10'(dut.u_pipe.g_pair[0].u_pair.u_bf1.u_line.g_track.run_q[
               dut.u_pipe.g_pair[0].u_pair.u_bf1.u_line.g_track.head_q].due -
               dut.u_pipe.g_pair[0].u_pair.u_bf1.u_line.g_track.now_q) >= 10'd128) begin
          @(negedge clk);
        end
        dut.u_pipe.g_pair[0].u_pair.u_bf1.u_line.g_track.now_q[7] = 1'b1;
      end
      5, 9: dut.u_input.pipe_re_q[12] = !dut.u_input.pipe_re_q[12];
      6, 8:
      dut.u_pipe.g_pair[1].u_pair.g_twiddle.u_twiddle.common_hi_q[5] =
          !dut.u_pipe.g_pair[1].u_pair.g_twiddle.u_twiddle.common_hi_q[5];
      7: begin
        // A counter one lower makes a pending run one cycle late, which moves the tags.
        now = 16'(dut.u_pipe.g_pair[1].u_pair.u_bf2.u_line.g_track.now_q);
        clear_lowest(now);
        dut.u_pipe.g_pair[1].u_pair.u_bf2.u_line.g_track.now_q = 7'(now);
      end
      default: $fatal(1, "unknown upset %0d", kind);
    endcase
    if (kind >= 5) begin
      want_fail[p]  = (kind >= 8) ? 2 : 1;
      upset_pass[p] = 1'b1;
    end
  endtask

  initial begin
    wait (rst_n);
    for (int f = 0; f < n_flush; f++) begin
      int done_before;
      armed = f;
      wait (trigger_cycle != 0);
      while (cycle < trigger_cycle + longint'(flush_delay[f])) @(posedge clk);
      @(negedge clk);
      if (flush_stop[f] != 0 && flush_on[f] != 0) begin
        $assertoff;
        done_before = y_frame;
        upset(flush_stop[f], flush_pass[f]);
        repeat (int'(StopWait)) @(negedge clk);
        stop_progress[f] = y_frame - done_before;
        if (stop_progress[f] != 0) begin
          $error("upset %0d did not stop the pipeline", flush_stop[f]);
          errors++;
        end
        $display("stop %0d at cycle %0d: %0d passes out while it lasted", flush_stop[f],
                 trigger_cycle, stop_progress[f]);
      end else if (flush_stop[f] == 10) begin
        $assertoff;
        ram_flip(f, flush_pass[f]);
        repeat (2000) @(negedge clk);
        $asserton;
        $display("RAM flip %0d at cycle %0d on pass %0d", f, trigger_cycle, flush_pass[f]);
      end else if (flush_stop[f] != 0) begin
        // The self-check assertions would fire on purpose.
        $assertoff;
        upset(flush_stop[f], flush_pass[f]);
        repeat (2000) @(negedge clk);
        $asserton;
        $display("upset %0d at cycle %0d on pass %0d", flush_stop[f], trigger_cycle, flush_pass[f]);
      end
      if (flush_on[f] != 0) begin
        flush = 1'b1;
        repeat (FlushCycles) @(negedge clk);
        flush = 1'b0;
        // As after reset, the window port is ready from the second cycle after the unit's flush,
        // which ends one cycle after flush.
        @(posedge clk);
        @(posedge clk);
        if (win_ready) begin
          $error("window port ready in the first cycle after a flush");
          errors++;
        end
        @(posedge clk);
        if (win_valid && !win_ready) begin
          $error("window beat offered in the first cycle after a flush not taken in the second");
          errors++;
        end
        $asserton;
        $display("flush %0d at cycle %0d (pass %0d, phase %0d, offset %0d)", f, trigger_cycle,
                 flush_pass[f], flush_phase[f], flush_offset[f]);
      end
      armed = -1;
      trigger_cycle = 0;
    end
  end

  // SEQUENCE
  initial begin
    int t_fd;
    load_cases();
    x_fd = $fopen("xbin.txt", "w");
    y_fd = $fopen("ysmp.txt", "w");
    v_fd = $fopen("verdicts.txt", "w");
    flip_fd = $fopen("flips.txt", "w");
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    event_ready_cycle = cycle + longint'(event_gap[0]);

    if (reset_cycle != 0) begin
      while (cycle < reset_cycle) @(negedge clk);
      mid_reset = 1'b1;
      rst_n = 1'b0;
      repeat (int'(ResetCycles)) @(negedge clk);
      rst_n = 1'b1;
      mid_reset = 1'b0;
      // Ready comes from a flop, so the beat offered in the first cycle is taken in the second.
      @(posedge clk);
      if (win_ready) begin
        $error("window port ready in the first cycle after reset");
        errors++;
      end
      @(posedge clk);
      if (!(win_valid && win_ready)) begin
        $error("window beat offered in the first cycle after reset not taken in the second");
        errors++;
      end
    end

    // The last flip may still wait out its assertion pause.
    while ((y_frame < n_pass || armed >= 0) && cycle < Timeout) @(posedge clk);
    repeat (20) @(posedge clk);
    if (y_frame < n_pass) begin
      $error("timeout with %0d of %0d passes out", y_frame, n_pass);
      errors++;
    end
    if (y_head != y_tail) begin
      $error("%0d products left over", y_tail - y_head);
      errors++;
    end

    t_fd = $fopen("timing.txt", "w");
    for (int p = 0; p < y_frame; p++) begin
      $fdisplay(t_fd, "%0d %0d %0d %0d %0d %0d %0d", p, cmd_cycle[p], first_beat_cycle[p],
                last_x_cycle[p], last_y_cycle[p] + RefineCycles, aborted[p], upset_pass[p]);
    end
    $fclose(t_fd);
    $fclose(x_fd);
    $fclose(y_fd);
    $fclose(v_fd);
    $fclose(flip_fd);
    $display("largest xbin hold in one frame %0d cycles, least reorder release slack %0d cycles",
             stall_max, slack_min);
    $display("windows waited %0d cycles for a reorder buffer", buffer_wait);
    $display("%0d verdicts, %0d dropped by a reset or flush", verdicts, dropped_verdicts);
    if (armed >= 0) begin
      $error("flush %0d never triggered", armed);
      errors++;
    end
    if (errors == 0) $display("TB PASS %0d passes, %0d cycles", y_frame, cycle);
    else $display("TB FAIL %0d errors", errors);
    $finish;
  end

endmodule
