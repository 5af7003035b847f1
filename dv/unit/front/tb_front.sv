module tb_front;
  import lh_pkg::*;

  localparam int KindBeat = 1;
  localparam int KindConfig = 2;
  localparam int KindReset = 3;
  localparam int KindEnd = 9;

  localparam int FieldRun = 0;
  localparam int FieldChEn = 1;
  localparam int FieldWin = 2;
  localparam int FieldMult = 3;
  localparam int FieldThresh = 4;
  localparam int FieldHoldoff = 5;
  localparam int FieldTap = 6;

  localparam longint unsigned TsMult = 64'h9E37_79B9_7F4A_7C15;
  localparam longint unsigned TsAdd = 64'h1234_5678_9ABC;

  logic clk;
  logic rst_n;
  logic adc_valid;
  logic [ChW-1:0] adc_channel;
  logic [SampleW-1:0] adc_sample;
  logic adc_sat;
  logic [TsW-1:0] timestamp;
  lh_cfg_t cfg;
  logic [ThrW-1:0] thresh[NumCh];
  logic [HoldoffW-1:0] holdoff[NumCh];
  logic [FirTapW-1:0] fir_tap[FirTaps];
  logic smp_valid;
  lh_sample_t smp;
  logic [SidxW-1:0] now;
  logic period_start;
  logic evt_valid;
  lh_event_t evt;
  logic mark_valid;
  lh_mark_t mark;
  logic armed;
  logic [ChW-1:0] bus_err;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  lh_front u_dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .adc_valid_i(adc_valid),
      .adc_channel_i(adc_channel),
      .adc_sample_i(adc_sample),
      .adc_sat_i(adc_sat),
      .timestamp_i(timestamp),
      .cfg_i(cfg),
      .thresh_i(thresh),
      .holdoff_i(holdoff),
      .fir_tap_i(fir_tap),
      .smp_valid_o(smp_valid),
      .smp_o(smp),
      .now_o(now),
      .period_start_o(period_start),
      .evt_valid_o(evt_valid),
      .evt_o(evt),
      .mark_valid_o(mark_valid),
      .mark_o(mark),
      .armed_o(armed),
      .bus_err_o(bus_err)
  );

  // STIMULUS
  int stim_fd;
  int log_fd;
  int errors;
  int cycle;
  int next_cycle;
  int kind;
  int arg_a;
  int arg_b;
  int arg_c;
  int reset_end;
  logic armed_seen;
  logic [SidxW-1:0] now_seen;
  int fir_pair;
  logic fir_pending;
  logic fir_next;  // FIR sums of a pair are written at the coming edge
  logic signed [SampleW-1:0] sample_value;

  function automatic logic [TsW-1:0] timestamp_of(input int at);
    longint unsigned value;
    value = longint'(at) * TsMult + TsAdd;
    return value[TsW-1:0];
  endfunction

  task automatic read_line();
    if ($fscanf(stim_fd, "%d %d %d %d %d", next_cycle, kind, arg_a, arg_b, arg_c) != 5) begin
      $fatal(1, "stim.txt: unreadable line after cycle %0d", next_cycle);
    end
  endtask

  task automatic apply_config(input int field, input int index, input int value);
    case (field)
      FieldRun: cfg.run = value[0];
      FieldChEn: cfg.ch_en = value[NumCh-1:0];
      FieldWin: cfg.coinc_win = value[CoincW-1:0];
      FieldMult: cfg.coinc_mult = value[ChW-1:0];
      FieldThresh: thresh[index] = value;
      FieldHoldoff: holdoff[index] = value[HoldoffW-1:0];
      FieldTap: fir_tap[index] = value[FirTapW-1:0];
      default: $fatal(1, "stim.txt: unknown field %0d", field);
    endcase
  endtask

  // OUTPUT LOG
  // Outputs are read at the falling edge, so a line's cycle is the cycle the output was high.
  task automatic log_outputs();
    if (smp_valid) begin
      sample_value = smp.sample;
      $fwrite(log_fd, "S %0d %0d %0d %0d %0d\n", cycle, smp.ch, smp.sidx, sample_value, smp.sat);
    end
    if (period_start) begin
      $fwrite(log_fd, "P %0d %0d\n", cycle, now);
    end else if (now != now_seen && rst_n) begin
      errors++;
      $display("ERROR cycle %0d: now_o changed without period_start_o", cycle);
    end
    now_seen = now;
    if (bus_err != '0) begin
      $fwrite(log_fd, "B %0d %0d\n", cycle, bus_err);
    end
    if (armed != armed_seen) begin
      $fwrite(log_fd, "A %0d %0d\n", cycle, armed);
      armed_seen = armed;
    end
    if (evt_valid) begin
      $fwrite(log_fd, "V %0d %0d %0d %0d\n", cycle, evt.t, evt.ts, evt.fired);
    end
    if (mark_valid) begin
      $fwrite(log_fd, "M %0d %0d %0d\n", cycle, mark.sidx, mark.ch);
    end
    if (evt_valid && mark_valid) begin
      errors++;
      $display("ERROR cycle %0d: event and mark in one cycle", cycle);
    end
    if (fir_pending) begin
      for (int c = 2 * fir_pair; c < 2 * fir_pair + 2; c++) begin
        $fwrite(log_fd, "F %0d %0d %0d %0d\n", cycle, now, c, u_dut.u_fir.s_now_o[c]);
      end
    end
    fir_next = u_dut.u_fir.mul_valid_q && u_dut.u_fir.mul_last_q;
    fir_pair = int'(u_dut.u_fir.mul_pair_q);
  endtask

  // MAIN LOOP
  initial begin
    rst_n = 1'b0;
    adc_valid = 1'b0;
    adc_channel = '0;
    adc_sample = '0;
    adc_sat = 1'b0;
    timestamp = '0;
    cfg = '0;
    cfg.ch_en = '1;
    for (int c = 0; c < NumCh; c++) begin
      thresh[c]  = 32'h7FFF_FFFF;
      holdoff[c] = HoldoffW'(16);
    end
    for (int k = 0; k < FirTaps; k++) begin
      fir_tap[k] = '0;
    end
    errors = 0;
    reset_end = 0;
    armed_seen = 1'b0;
    now_seen = '0;
    fir_pending = 1'b0;
    fir_next = 1'b0;

    stim_fd = $fopen("stim.txt", "r");
    if (stim_fd == 0) $fatal(1, "stim.txt not found, run prep.py first");
    log_fd = $fopen("front_log.txt", "w");
    read_line();

    cycle = 0;
    forever begin
      @(negedge clk);
      log_outputs();
      adc_valid = 1'b0;
      adc_sat   = 1'b0;
      while (next_cycle == cycle && kind != KindEnd) begin
        case (kind)
          KindBeat: begin
            adc_valid = 1'b1;
            adc_channel = ChW'(arg_a);
            adc_sample = SampleW'(arg_b);
            adc_sat = arg_c[0];
          end
          KindConfig: apply_config(arg_a, arg_b, arg_c);
          KindReset: reset_end = cycle + arg_a;
          default: $fatal(1, "stim.txt: unknown kind %0d", kind);
        endcase
        read_line();
      end
      rst_n = (cycle >= reset_end);
      fir_pending = fir_next && rst_n;
      timestamp = timestamp_of(cycle);
      if (kind == KindEnd && next_cycle == cycle) break;
      if (next_cycle < cycle) $fatal(1, "stim.txt: cycle %0d out of order", next_cycle);
      cycle++;
    end

    $fwrite(log_fd, "D %0d %0d\n", cycle, errors);
    $fclose(log_fd);
    $fclose(stim_fd);
    if (errors != 0) begin
      $display("TB FAILED with %0d errors", errors);
    end else begin
      $display("TB finished after %0d cycles", cycle);
    end
    $finish;
  end

endmodule
