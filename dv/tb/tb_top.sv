module tb_top;
  import lh_pkg::*;

  localparam time HalfPeriod = 7.8125ns;

  // CLOCK, CYCLE NUMBER AND TIME
  logic clk;
  logic rst_n;
  logic [63:0] cycle;  // number of the current rising edge

  initial begin
    clk = 1'b0;
    forever begin
      #(HalfPeriod) clk = 1'b1;
      #(HalfPeriod) clk = 1'b0;
    end
  end

  initial cycle = '0;
  always @(posedge clk) cycle <= cycle + 64'd1;

  // DUT PORTS
  logic adc_valid;
  logic [ChW-1:0] adc_channel;
  logic [SampleW-1:0] adc_sample;
  logic adc_sat;
  logic [TsW-1:0] timestamp;
  logic [ApbAddrW-1:0] paddr;
  logic psel;
  logic penable;
  logic pwrite;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic [31:0] tdata;
  logic tvalid;
  logic tready;
  logic tlast;
  logic irq;

  assign timestamp = cycle[TsW-1:0];

`ifdef LH_PSD_R
  `define LH_DUT lh_psd_r
`else
  `define LH_DUT lh_psd_c
`endif

  `LH_DUT u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .adc_valid_i    (adc_valid),
      .adc_channel_i  (adc_channel),
      .adc_sample_i   (adc_sample),
      .adc_sat_i      (adc_sat),
      .timestamp_i    (timestamp),
      .paddr_i        (paddr),
      .psel_i         (psel),
      .penable_i      (penable),
      .pwrite_i       (pwrite),
      .pwdata_i       (pwdata),
      .pstrb_i        (pstrb),
      .pprot_i        (pprot),
      .prdata_o       (prdata),
      .pready_o       (pready),
      .pslverr_o      (pslverr),
      .m_axis_tdata_o (tdata),
      .m_axis_tvalid_o(tvalid),
      .m_axis_tready_i(tready),
      .m_axis_tlast_o (tlast),
      .irq_o          (irq)
  );

  // BUS MODELS
  logic adc_done;
  logic apb_done;
  logic [63:0] apb_completed;
  logic [63:0] records;
  logic [63:0] words;

  lh_adc_driver u_adc (
      .clk_i        (clk),
      .cycle_i      (cycle),
      .adc_valid_o  (adc_valid),
      .adc_channel_o(adc_channel),
      .adc_sample_o (adc_sample),
      .adc_sat_o    (adc_sat),
      .done_o       (adc_done)
  );

  lh_apb_master u_apb (
      .clk_i      (clk),
      .cycle_i    (cycle),
      .paddr_o    (paddr),
      .psel_o     (psel),
      .penable_o  (penable),
      .pwrite_o   (pwrite),
      .pwdata_o   (pwdata),
      .pstrb_o    (pstrb),
      .pprot_o    (pprot),
      .prdata_i   (prdata),
      .pready_i   (pready),
      .pslverr_i  (pslverr),
      .irq_i      (irq),
      .done_o     (apb_done),
      .completed_o(apb_completed)
  );

  lh_axis_sink u_sink (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .cycle_i  (cycle),
      .tdata_i  (tdata),
      .tvalid_i (tvalid),
      .tready_o (tready),
      .tlast_i  (tlast),
      .records_o(records),
      .words_o  (words)
  );

  lh_raw_marks u_raw_marks (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .cycle_i (cycle),
      .tdata_i (tdata),
      .tvalid_i(tvalid),
      .tready_i(tready),
      .tlast_i (tlast)
  );

  lh_port_rules u_rules (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .cycle_i  (cycle),
      .paddr_i  (paddr),
      .psel_i   (psel),
      .penable_i(penable),
      .pwrite_i (pwrite),
      .pwdata_i (pwdata),
      .pready_i (pready),
      .pslverr_i(pslverr),
      .tdata_i  (tdata),
      .tvalid_i (tvalid),
      .tready_i (tready),
      .tlast_i  (tlast),
      .irq_i    (irq)
  );

  lh_upset u_upset (
      .clk_i  (clk),
      .cycle_i(cycle)
  );

  // RESETS
  // rst_n is low at exactly the rising edges of each listed span
  string  case_dir;
  longint reset_start [$];
  longint reset_length[$];

  initial begin
    int fd;
    longint start;
    longint length;
    longint restart;

    // a falling edge before the first clock edge starts the asynchronous reset
    rst_n = 1'b1;
    #1ns rst_n = 1'b0;
    if (!$value$plusargs("case=%s", case_dir)) $fatal(1, "TB_ERROR no +case given");
    fd = $fopen({case_dir, "/tb_resets.txt"}, "r");
    if (fd == 0) $fatal(1, "TB_ERROR cannot open %s/tb_resets.txt", case_dir);
    while ($fscanf(
        fd, "%d %d %d", start, length, restart
    ) == 3) begin
      reset_start.push_back(start);
      reset_length.push_back(length);
    end
    $fclose(fd);
    if (reset_start.size() == 0 || reset_start[0] != 0)
      $fatal(1, "TB_ERROR the case has no reset at cycle 0");

    // falling edges, where cycle already names the coming rising edge
    foreach (reset_start[i]) begin
      while (longint'(cycle) < reset_start[i]) @(negedge clk);
      rst_n = 1'b0;
      while (longint'(cycle) < reset_start[i] + reset_length[i]) @(negedge clk);
      rst_n = 1'b1;
    end
  end

  // STORE BIT FLIPS
  // tb_flips.txt holds lines of cycle, set, word, bit mask (hex) and mode. Mode 1 waits from
  // that cycle for the next classifier grant of the store, so the flip lands inside an inference.
`ifndef LH_PSD_R
  task automatic store_flip(input int unsigned set, input int unsigned word,
                            input int unsigned bit_index);
    int unsigned address;
    address = set * ChSetStride + word;
    case (address / 2048)
      0: u_dut.u_top.u_cstore.u_mem.g_bank[0].u_ram.u_model.flip_bit(address % 2048, bit_index);
      1: u_dut.u_top.u_cstore.u_mem.g_bank[1].u_ram.u_model.flip_bit(address % 2048, bit_index);
      2: u_dut.u_top.u_cstore.u_mem.g_bank[2].u_ram.u_model.flip_bit(address % 2048, bit_index);
      3: u_dut.u_top.u_cstore.u_mem.g_bank[3].u_ram.u_model.flip_bit(address % 2048, bit_index);
      4: u_dut.u_top.u_cstore.u_mem.g_bank[4].u_ram.u_model.flip_bit(address % 2048, bit_index);
      5: u_dut.u_top.u_cstore.u_mem.g_bank[5].u_ram.u_model.flip_bit(address % 2048, bit_index);
      default:
      u_dut.u_top.u_cstore.u_mem.g_bank[6].u_ram.u_model.flip_bit(address % 2048, bit_index);
    endcase
  endtask

  initial begin
    string dir;
    int fd;
    longint at;
    int unsigned set;
    int unsigned word;
    logic [63:0] mask;
    int mode;

    if ($value$plusargs("case=%s", dir)) begin
      fd = $fopen({dir, "/tb_flips.txt"}, "r");
      if (fd != 0) begin
        while ($fscanf(
            fd, "%d %d %d %h %d", at, set, word, mask, mode
        ) == 5) begin
          while (longint'(cycle) < at) @(negedge clk);
          if (mode == 1) begin
            do @(negedge clk); while (!u_dut.u_top.u_cstore.cls_gnt_o);
          end
          for (int b = 0; b < 64; b++) begin
            if (mask[b]) store_flip(set, word, b);
          end
          $display("TB_NOTE %0d flipped set %0d word %0d mask %016x", cycle, set, word, mask);
        end
        $fclose(fd);
      end
    end
  end
`endif

  // END OF RUN AND WATCHDOG
  longint end_cycle;
  longint expect_records;
  longint watchdog_cycles;
  longint drain_cycles;
  longint max_cycles;

  initial begin
    longint last_progress;
    logic [63:0] seen_records;
    logic [63:0] seen_apb;
    longint drain_left;

    if (!$value$plusargs("end_cycle=%d", end_cycle)) end_cycle = 0;
    if (!$value$plusargs("expect_records=%d", expect_records)) expect_records = 0;
    if (!$value$plusargs("watchdog=%d", watchdog_cycles)) watchdog_cycles = 400000;
    if (!$value$plusargs("drain=%d", drain_cycles)) drain_cycles = 20000;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = end_cycle + 50000000;

    last_progress = 0;
    seen_records = '0;
    seen_apb = '0;
    drain_left = drain_cycles;

    forever begin
      @(posedge clk);
      if (records != seen_records || apb_completed != seen_apb) begin
        seen_records = records;
        seen_apb = apb_completed;
        last_progress = longint'(cycle);
      end

      if (longint'(cycle) >= end_cycle && adc_done && apb_done) begin
        if (longint'(records) >= expect_records) begin
          drain_left--;
          if (drain_left <= 0) break;
        end else if (longint'(cycle) - last_progress > watchdog_cycles
                     && longint'(cycle) - end_cycle > watchdog_cycles) begin
          $display("TB_ERROR %0d watchdog: %0d of %0d records and no progress for %0d cycles",
                   cycle, records, expect_records, longint'(cycle) - last_progress);
          break;
        end
      end

      if (longint'(cycle) >= max_cycles) begin
        $display("TB_ERROR %0d cycle limit reached with %0d of %0d records", cycle, records,
                 expect_records);
        break;
      end
    end

    $display("TB_DONE cycles %0d records %0d words %0d apb %0d", cycle, records, words,
             apb_completed);
    $finish;
  end

endmodule
