// Unit testbench of lh_ring, driven from prep.py files and checked by check.py.
`include "lh_assert.svh"

module tb_ring;
  import lh_pkg::*;

  localparam int unsigned MaxPasses = 64;
  localparam int unsigned MaxFlips = 2048;
  localparam int unsigned MaxHolds = 8;
  localparam int unsigned MaxUpsets = 64;
  localparam int unsigned ScrubInterval = 5;  // short, so that a walk fits the run
  localparam int unsigned MaxStall = 200000;
  localparam int unsigned MaxRaw = 16;
  localparam int unsigned MaxFlushes = 8;
  localparam int unsigned RawAheadBeats = 32;  // a word is read only after the beat 32 before it

  logic clk;
  logic rst_n;
  logic flush;
  logic ring_flush;  // flush inside the ring, one cycle behind flush

  logic smp_valid;
  lh_sample_t smp;
  logic [SidxW-1:0] now;
  logic pass_valid;
  logic pass_ready;
  lh_pass_cmd_t pass;
  logic win_valid;
  logic win_ready;
  lh_win_beat_t win;
  logic stat_valid;
  lh_pass_stat_t stat;
  logic lock_valid;
  logic [SidxW-1:0] lock_sidx;
  logic overrun;
  logic cor;
  logic unc;
  logic log_valid;
  lh_ring_log_t log_entry;
  logic log_pop;
  logic [RingLogCntW-1:0] log_count;
  logic [RingLogLostW-1:0] log_lost;
  logic raw_req_valid;
  logic raw_req_ready;
  logic [SidxW-1:0] raw_req_t;
  logic raw_valid;
  logic raw_ready;
  lh_raw_beat_t raw;
  lh_raw_trailer_t raw_trailer;
  logic tmr_err;

  always begin
    clk = 1'b0;
    #5;
    clk = 1'b1;
    #5;
  end

  lh_ring #(
      .ScrubInterval(ScrubInterval)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .flush_i        (flush),
      .smp_valid_i    (smp_valid),
      .smp_i          (smp),
      .now_i          (now),
      .pass_valid_i   (pass_valid),
      .pass_ready_o   (pass_ready),
      .pass_i         (pass),
      .win_valid_o    (win_valid),
      .win_ready_i    (win_ready),
      .win_o          (win),
      .stat_valid_o   (stat_valid),
      .stat_o         (stat),
      .lock_valid_i   (lock_valid),
      .lock_sidx_i    (lock_sidx),
      .overrun_o      (overrun),
      .cor_o          (cor),
      .unc_o          (unc),
      .log_valid_o    (log_valid),
      .log_o          (log_entry),
      .log_pop_i      (log_pop),
      .log_count_o    (log_count),
      .log_lost_o     (log_lost),
      .raw_req_valid_i(raw_req_valid),
      .raw_req_ready_o(raw_req_ready),
      .raw_req_t_i    (raw_req_t),
      .raw_valid_o    (raw_valid),
      .raw_ready_i    (raw_ready),
      .raw_o          (raw),
      .raw_trailer_o  (raw_trailer),
      .tmr_err_o      (tmr_err)
  );

  // RAM PORT PROBES
  logic [NumCh-1:0] ram_write;
  logic [RingAddrW-1:0] ram_addr[NumCh];
  logic [RingCodeW-1:0] ram_wdata[NumCh];

  for (genvar c = 0; c < NumCh; c++) begin : g_probe
    assign ram_write[c] = u_dut.g_bank[c].u_bank.u_ram.req_i && u_dut.g_bank[c].u_bank.u_ram.we_i;
    assign ram_addr[c]  = u_dut.g_bank[c].u_bank.u_ram.addr_i;
    assign ram_wdata[c] = u_dut.g_bank[c].u_bank.u_ram.wdata_i;
  end

  // STIMULUS FILES
  // Flips, passes and window holds are keyed by stimulus row. A row may ask to wait for a scrub
  // read first, so rows and cycles part once the first such row is reached.
  int stim_fd, beats_fd, stats_fd, accepts_fd, offers_fd, events_fd;
  int access_fd, writes_fd, stalls_fd, dump_fd, upsets_fd;
  int next_upset;
  bit upset_armed;
  int pass_row[MaxPasses];
  int pass_id[MaxPasses];
  int pass_ch[MaxPasses];
  logic [SidxW-1:0] pass_t[MaxPasses];
  int num_passes;
  int flip_row[MaxFlips];
  int flip_ch[MaxFlips];
  int flip_addr[MaxFlips];
  int flip_index[MaxFlips];
  int num_flips;
  int hold_row[MaxHolds];
  int hold_ch[MaxHolds];
  int hold_addr[MaxHolds];
  int num_holds;
  int upset_row[MaxUpsets];
  int upset_kind[MaxUpsets];
  int upset_bit[MaxUpsets];
  int num_upsets;
  int raw_row[MaxRaw];
  logic [SidxW-1:0] raw_t[MaxRaw];
  int raw_mode[MaxRaw];
  int raw_arg1[MaxRaw];
  logic [SidxW-1:0] raw_arg2[MaxRaw];
  int num_raw;
  int flush_row[MaxFlushes];
  int flush_kind[MaxFlushes];
  int num_flushes;

  task automatic load_lists();
    int fd;
    int a, b, c;
    logic [31:0] d;
    logic [31:0] r_arg2;
    fd = $fopen("passes.txt", "r");
    if (fd == 0) $fatal(1, "passes.txt missing");
    num_passes = 0;
    while ($fscanf(
        fd, "%h %h %h %h", a, b, c, d
    ) == 4) begin
      pass_row[num_passes] = a;
      pass_id[num_passes]  = b;
      pass_ch[num_passes]  = c;
      pass_t[num_passes]   = d;
      num_passes++;
    end
    $fclose(fd);
    fd = $fopen("flips.txt", "r");
    if (fd == 0) $fatal(1, "flips.txt missing");
    num_flips = 0;
    while ($fscanf(
        fd, "%h %h %h %h", a, b, c, d
    ) == 4) begin
      flip_row[num_flips] = a;
      flip_ch[num_flips] = b;
      flip_addr[num_flips] = c;
      flip_index[num_flips] = int'(d);
      num_flips++;
    end
    $fclose(fd);
    fd = $fopen("upsets.txt", "r");
    if (fd == 0) $fatal(1, "upsets.txt missing");
    num_upsets = 0;
    while ($fscanf(
        fd, "%h %h %h", a, b, c
    ) == 3) begin
      if (num_upsets == MaxUpsets) $fatal(1, "upsets.txt has more than %0d rows", MaxUpsets);
      upset_row[num_upsets]  = a;
      upset_kind[num_upsets] = b;
      upset_bit[num_upsets]  = c;
      num_upsets++;
    end
    $fclose(fd);
    fd = $fopen("raw_reqs.txt", "r");
    if (fd == 0) $fatal(1, "raw_reqs.txt missing");
    num_raw = 0;
    while ($fscanf(
        fd, "%h %h %h %h %h", a, d, b, c, r_arg2
    ) == 5) begin
      raw_row[num_raw]  = a;
      raw_t[num_raw]    = d;
      raw_mode[num_raw] = b;
      raw_arg1[num_raw] = c;
      raw_arg2[num_raw] = r_arg2;
      num_raw++;
    end
    $fclose(fd);
    fd = $fopen("flushes.txt", "r");
    if (fd == 0) $fatal(1, "flushes.txt missing");
    num_flushes = 0;
    while ($fscanf(
        fd, "%h %h", a, b
    ) == 2) begin
      flush_row[num_flushes]  = a;
      flush_kind[num_flushes] = b;
      num_flushes++;
    end
    $fclose(fd);
    fd = $fopen("holds.txt", "r");
    if (fd == 0) $fatal(1, "holds.txt missing");
    num_holds = 0;
    while ($fscanf(
        fd, "%h %h %h", a, b, c
    ) == 3) begin
      hold_row[num_holds]  = a;
      hold_ch[num_holds]   = b;
      hold_addr[num_holds] = c;
      num_holds++;
    end
    $fclose(fd);
  endtask

  // The generate index of a bank must be constant, so every channel has its own line.
  task automatic flip(input int ch, input int addr, input int index);
    case (ch)
      0: u_dut.g_bank[0].u_bank.u_ram.u_model.flip_bit(addr, index);
      1: u_dut.g_bank[1].u_bank.u_ram.u_model.flip_bit(addr, index);
      2: u_dut.g_bank[2].u_bank.u_ram.u_model.flip_bit(addr, index);
      3: u_dut.g_bank[3].u_bank.u_ram.u_model.flip_bit(addr, index);
      4: u_dut.g_bank[4].u_bank.u_ram.u_model.flip_bit(addr, index);
      5: u_dut.g_bank[5].u_bank.u_ram.u_model.flip_bit(addr, index);
      6: u_dut.g_bank[6].u_bank.u_ram.u_model.flip_bit(addr, index);
      7: u_dut.g_bank[7].u_bank.u_ram.u_model.flip_bit(addr, index);
      8: u_dut.g_bank[8].u_bank.u_ram.u_model.flip_bit(addr, index);
      9: u_dut.g_bank[9].u_bank.u_ram.u_model.flip_bit(addr, index);
      10: u_dut.g_bank[10].u_bank.u_ram.u_model.flip_bit(addr, index);
      11: u_dut.g_bank[11].u_bank.u_ram.u_model.flip_bit(addr, index);
      default: $fatal(1, "flip channel %0d", ch);
    endcase
  endtask

  function automatic logic [RingCodeW-1:0] peek(input int ch, input int addr);
    case (ch)
      0: return u_dut.g_bank[0].u_bank.u_ram.u_model.peek(addr);
      1: return u_dut.g_bank[1].u_bank.u_ram.u_model.peek(addr);
      2: return u_dut.g_bank[2].u_bank.u_ram.u_model.peek(addr);
      3: return u_dut.g_bank[3].u_bank.u_ram.u_model.peek(addr);
      4: return u_dut.g_bank[4].u_bank.u_ram.u_model.peek(addr);
      5: return u_dut.g_bank[5].u_bank.u_ram.u_model.peek(addr);
      6: return u_dut.g_bank[6].u_bank.u_ram.u_model.peek(addr);
      7: return u_dut.g_bank[7].u_bank.u_ram.u_model.peek(addr);
      8: return u_dut.g_bank[8].u_bank.u_ram.u_model.peek(addr);
      9: return u_dut.g_bank[9].u_bank.u_ram.u_model.peek(addr);
      10: return u_dut.g_bank[10].u_bank.u_ram.u_model.peek(addr);
      11: return u_dut.g_bank[11].u_bank.u_ram.u_model.peek(addr);
      default: return '0;
    endcase
  endfunction

  // REGISTER UPSETS
  // An armed upset flips one bit of a datapath register at the first falling edge at which its
  // register holds live data, and the logic then runs on from the flipped value. Kinds 6 to 8
  // flip a bit of one copy of the raw readout's voted sequencing state in the middle of a
  // readout: bit 0 is the active flag, bits 5:1 the credit and bits 10:6 the read pointer. Kinds
  // 9 to 12 flip a side field of the window stream: the pass id register, the sat flag of the
  // status after the last word is buffered, the uncorr accumulator and an id bit of the FIFO head.
  // Kinds 13 to 15 flip a bit of one copy of the window reader's voted read position while it
  // issues: bits 8:0 the word count, 18:9 the address and 22:19 the channel. From kind 9 on the
  // bit field carries the id of the pass to hit above bit 8. An upset is armed once its row is
  // reached and the one before it has been applied.
  localparam int unsigned FifoXLsb = 4 * SampleW + SampleW;  // x lanes sit above the check copy
  localparam int unsigned FifoIdLsb = FifoXLsb + 4 * DiffW + 1;  // id sits above the last flag

  function automatic bit upset_ready(input int kind, input int id);
    case (kind)
      0, 1: return u_dut.u_pre.sum_valid_q;
      2, 3: return u_dut.u_win.active_q;
      4: return u_dut.u_win.data_valid_q;
      5: return u_dut.u_win.src_running_q && u_dut.u_win.fifo_out_valid && !u_dut.u_win.src_phase_q;
      6, 7, 8: return u_dut.g_raw.seq.issuing && (u_dut.g_raw.seq.credit > 2);
      9: return u_dut.u_win.active_q && (u_dut.u_win.rd.issued >= 100) && (u_dut.u_win.id_q == id);
      10: begin
        return u_dut.u_win.fifo_out_valid && u_dut.u_win.head.last && (u_dut.u_win.win_o.id == id);
      end
      11: begin
        return u_dut.u_win.data_valid_q && (u_dut.u_win.rd.issued >= 50) &&
            (u_dut.u_win.data_tag_q.id == id);
      end
      12: begin
        return u_dut.u_win.src_running_q && u_dut.u_win.fifo_out_valid &&
            !u_dut.u_win.src_phase_q && (u_dut.u_win.out_count_q >= 300) &&
            (u_dut.u_win.head.id == id);
      end
      13, 14, 15: begin
        return u_dut.u_win.active_q && (u_dut.u_win.rd.issued >= 16) && (u_dut.u_win.id_q == id);
      end
      default: return 1'b0;
    endcase
  endfunction

  task automatic apply_upset(input int kind, input int index);
    case (kind)
      0: u_dut.u_pre.acc_q[index] = ~u_dut.u_pre.acc_q[index];
      1: u_dut.u_pre.check_acc_q[index] = ~u_dut.u_pre.check_acc_q[index];
      2: u_dut.u_win.baseline_q[index] = ~u_dut.u_win.baseline_q[index];
      3: u_dut.u_win.check_base_q[index] = ~u_dut.u_win.check_base_q[index];
      4: u_dut.u_win.word_q[index] = ~u_dut.u_win.word_q[index];
      5: begin
        u_dut.u_win.u_fifo.mem_q[u_dut.u_win.u_fifo.rd_ptr_q][FifoXLsb+index] =
            ~u_dut.u_win.u_fifo.mem_q[u_dut.u_win.u_fifo.rd_ptr_q][FifoXLsb+index];
      end
      6: begin
        u_dut.g_raw.u_seq.g_copy[0].u_copy.copy_q[index] =
            ~u_dut.g_raw.u_seq.g_copy[0].u_copy.copy_q[index];
      end
      7: begin
        u_dut.g_raw.u_seq.g_copy[1].u_copy.copy_q[index] =
            ~u_dut.g_raw.u_seq.g_copy[1].u_copy.copy_q[index];
      end
      8: begin
        u_dut.g_raw.u_seq.g_copy[2].u_copy.copy_q[index] =
            ~u_dut.g_raw.u_seq.g_copy[2].u_copy.copy_q[index];
      end
      9: u_dut.u_win.id_q[index] = ~u_dut.u_win.id_q[index];
      10: u_dut.u_win.stat_q.sat = ~u_dut.u_win.stat_q.sat;
      11: u_dut.u_win.unc_seen_q = ~u_dut.u_win.unc_seen_q;
      12: begin
        u_dut.u_win.u_fifo.mem_q[u_dut.u_win.u_fifo.rd_ptr_q][FifoIdLsb+index] =
            ~u_dut.u_win.u_fifo.mem_q[u_dut.u_win.u_fifo.rd_ptr_q][FifoIdLsb+index];
      end
      13: begin
        u_dut.u_win.u_read.g_copy[0].u_copy.copy_q[index] =
            ~u_dut.u_win.u_read.g_copy[0].u_copy.copy_q[index];
      end
      14: begin
        u_dut.u_win.u_read.g_copy[1].u_copy.copy_q[index] =
            ~u_dut.u_win.u_read.g_copy[1].u_copy.copy_q[index];
      end
      15: begin
        u_dut.u_win.u_read.g_copy[2].u_copy.copy_q[index] =
            ~u_dut.u_win.u_read.g_copy[2].u_copy.copy_q[index];
      end
      default: $fatal(1, "upset kind %0d", kind);
    endcase
  endtask

  // FLUSHES
  // An armed flush starts at the first falling edge at which the readers are in the state of its
  // kind: 0 in the middle of a pre-read with the window reader idle, 1 in the middle of a window
  // stream with the pre-reader idle, 2 with a pass waiting in the pre-reader behind a stream.
  int next_flush;
  bit flush_armed;
  int flush_left;
  int flushes_fd;

  function automatic bit flush_ready(input int kind);
    case (kind)
      0: begin
        return u_dut.u_pre.rd_req_o && u_dut.u_pre.issued_q >= 40 && !u_dut.u_win.active_q &&
            !u_dut.u_win.fifo_out_valid;
      end
      1: return u_dut.u_win.src_running_q && u_dut.u_win.rd.issued >= 300 && u_dut.u_pre.accept_q;
      2: return u_dut.u_pre.job_valid_o && u_dut.u_win.src_running_q;
      default: return 1'b0;
    endcase
  endfunction

  // DRIVER AND MONITOR
  // Inputs change on the falling edge. Outputs are logged a step later with the number of the
  // rising edge that samples them.
  int cycle;
  int row;
  int next_pass;
  int next_flip;
  int next_hold;
  bit have_row;
  bit sync_wait;
  int sync_ch;
  int sync_addr;
  int sync_delay;
  int stall;
  bit ready_hold;
  bit ready_kick;
  int ready_ch;
  int ready_addr;
  bit scrub_read;
  bit in_frame;
  bit offered;
  int gaps;
  int win_blocked;
  int pre_blocked;
  int beats;
  int frames;
  int hold_until;
  int errors;

  // RAW READOUT
  // The sink follows the mode of the latest accepted request: 0 always ready, 1 ready in about
  // half the cycles, 2 ready except from beat arg1 until the period arg2 opens, 3 ready in the
  // first arg2 cycles of every arg1.
  int raw_fd;
  int next_raw;
  bit raw_taken;
  int raw_cur_mode;
  int raw_cur_arg1;
  logic [SidxW-1:0] raw_cur_arg2;
  int raw_granted;  // words read for the current readout
  int raw_sent;  // beats accepted before this cycle
  int raw_beats;
  int raw_ahead_max;
  int raw_ahead_errors;
  logic [SidxW-1:0] raw_diff;
  bit taken;
  logic signed [DiffW-1:0] x_even;  // struct members print wider than declared
  logic signed [DiffW-1:0] x_odd;
  logic signed [SampleW-1:0] baseline;

  // ERROR LOG READS
  // Reads are tried in about one cycle in four, from their own LFSR so that the other random
  // draws stay as they were. A try pops only a held entry, as the register file does. Once LOST
  // passes 100 it is set near saturation, to reach the saturation within the run, and reads stop
  // until the next reset, so that the reset finds a full log.
  localparam int unsigned LostPreset = 65520;
  localparam int unsigned LostPresetAt = 100;
  int log_fd;
  bit pop_try;
  logic [15:0] pop_lfsr;
  bit lost_preset_done;
  bit pops_halted;
  int last_count;
  int last_lost;

  initial begin
    logic r_rst, r_valid, r_sat, r_lock_valid;
    logic [ChW-1:0] r_ch;
    logic [SampleW-1:0] r_sample;
    logic [SidxW-1:0] r_sidx, r_lock;
    logic [31:0] r_sync;
    rst_n = 1'b0;
    smp_valid = 1'b0;
    smp = '0;
    now = '0;
    pass_valid = 1'b0;
    pass = '0;
    win_ready = 1'b0;
    lock_valid = 1'b0;
    lock_sidx = '0;
    raw_req_valid = 1'b0;
    raw_req_t = '0;
    raw_ready = 1'b0;
    next_raw = 0;
    raw_taken = 0;
    raw_cur_mode = 0;
    raw_cur_arg1 = 0;
    raw_cur_arg2 = '0;
    raw_granted = 0;
    raw_sent = 0;
    raw_beats = 0;
    raw_ahead_max = 0;
    raw_ahead_errors = 0;
    load_lists();
    raw_fd = $fopen("raw.txt", "w");
    stim_fd = $fopen("stim.txt", "r");
    beats_fd = $fopen("beats.txt", "w");
    stats_fd = $fopen("stats.txt", "w");
    accepts_fd = $fopen("accepts.txt", "w");
    offers_fd = $fopen("offers.txt", "w");
    events_fd = $fopen("events.txt", "w");
    access_fd = $fopen("access.txt", "w");
    writes_fd = $fopen("writes.txt", "w");
    stalls_fd = $fopen("stalls.txt", "w");
    upsets_fd = $fopen("applied.txt", "w");
    log_fd = $fopen("log.txt", "w");
    log_pop = 1'b0;
    pop_try = 0;
    pop_lfsr = 16'hACE1;
    lost_preset_done = 0;
    pops_halted = 0;
    last_count = -1;
    last_lost = -1;
    next_upset = 0;
    upset_armed = 0;
    next_flush = 0;
    flush_armed = 0;
    flush_left = 0;
    flush = 1'b0;
    ring_flush = 1'b0;
    flushes_fd = $fopen("flushes_applied.txt", "w");
    if (stim_fd == 0) $fatal(1, "stim.txt missing");
    cycle = 0;
    row = 0;
    next_pass = 0;
    next_flip = 0;
    next_hold = 0;
    have_row = 0;
    sync_wait = 0;
    sync_delay = 0;
    stall = 0;
    ready_hold = 0;
    ready_kick = 0;
    in_frame = 0;
    offered = 0;
    taken = 0;
    gaps = 0;
    win_blocked = 0;
    pre_blocked = 0;
    beats = 0;
    frames = 0;
    hold_until = 0;
    errors = 0;

    // reset from random state
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    forever begin
      @(negedge clk);
      cycle++;
      if (!have_row) begin
        if ($fscanf(
                stim_fd,
                "%h %h %h %h %h %h %h %h %h",
                r_rst,
                r_valid,
                r_ch,
                r_sidx,
                r_sample,
                r_sat,
                r_lock_valid,
                r_lock,
                r_sync
            ) != 9) begin
          break;
        end
        have_row = 1;
        if (r_sync[24]) begin
          sync_wait  = 1;
          sync_delay = int'(r_sync[19:16]);
          sync_ch    = int'(r_sync[13:10]);
          sync_addr  = int'(r_sync[9:0]);
        end
      end

      if (sync_wait || sync_delay != 0) begin
        // idle cycle while a row waits for its scrub read
        smp_valid = 1'b0;
        stall++;
        if (!sync_wait) sync_delay--;
        if (stall > MaxStall) $fatal(1, "tb_ring: row %0d waits too long for its scrub read", row);
      end else begin
        // inputs of this cycle
        have_row = 0;
        row++;
        if (stall != 0) $fwrite(stalls_fd, "%0d %0d\n", row, stall);
        stall = 0;
        rst_n = r_rst;
        smp_valid = r_valid;
        smp.ch = r_ch;
        smp.sidx = r_sidx;
        smp.sample = r_sample;
        smp.sat = r_sat;
        if (r_valid && r_ch == 0) now = r_sidx;
        lock_valid = r_lock_valid;
        lock_sidx  = r_lock;

        while (next_flip < num_flips && flip_row[next_flip] == row) begin
          flip(flip_ch[next_flip], flip_addr[next_flip], flip_index[next_flip]);
          next_flip++;
        end
        if (next_upset < num_upsets && upset_row[next_upset] <= row) upset_armed = 1;
        if (next_flush < num_flushes && flush_row[next_flush] == row) flush_armed = 1;
        while (next_hold < num_holds && hold_row[next_hold] == row) begin
          ready_hold = 1;
          ready_ch   = hold_ch[next_hold];
          ready_addr = hold_addr[next_hold];
          next_hold++;
        end
      end

      if (upset_armed && upset_ready(upset_kind[next_upset], upset_bit[next_upset] >> 8)) begin
        apply_upset(upset_kind[next_upset], upset_bit[next_upset] & 8'hff);
        $fwrite(upsets_fd, "%0d %0d %0d\n", cycle, upset_kind[next_upset], upset_bit[next_upset]);
        upset_armed = 0;
        next_upset++;
      end

      ring_flush = flush && rst_n;
      if (flush_left != 0) flush_left--;
      if (!rst_n) flush_left = 0;
      if (flush_left == 0 && flush_armed && flush_ready(flush_kind[next_flush])) begin
        flush_left = FlushCycles;
        $fwrite(flushes_fd, "%0d %0d\n", cycle, flush_kind[next_flush]);
        flush_armed = 0;
        next_flush++;
      end
      flush = (flush_left != 0);

      pop_lfsr = {pop_lfsr[14:0], pop_lfsr[15] ^ pop_lfsr[14] ^ pop_lfsr[12] ^ pop_lfsr[3]};
      if (!rst_n) pops_halted = 0;
      if (!lost_preset_done && rst_n && log_lost >= RingLogLostW'(LostPresetAt)) begin
        u_dut.u_log.lost_q = RingLogLostW'(LostPreset);
        $fwrite(log_fd, "%0d preset %0d\n", cycle, LostPreset);
        lost_preset_done = 1;
        pops_halted = 1;
      end
      pop_try = !pops_halted && (pop_lfsr[1:0] == 2'b00);

      if (taken) pass_valid = 1'b0;
      taken = 0;
      if (ring_flush) begin
        in_frame = 0;
        offered  = 0;
      end
      if (!rst_n) begin
        pass_valid = 1'b0;
        in_frame = 0;
        offered = 0;
      end else if (!pass_valid && next_pass < num_passes && row >= pass_row[next_pass]) begin
        pass_valid = 1'b1;
        pass.id = PassIdW'(pass_id[next_pass]);
        pass.ch = ChW'(pass_ch[next_pass]);
        pass.t = pass_t[next_pass];
      end

      if (raw_taken) raw_req_valid = 1'b0;
      raw_taken = 0;
      if (!rst_n) begin
        raw_req_valid = 1'b0;
      end else if (!raw_req_valid && next_raw < num_raw && row >= raw_row[next_raw]) begin
        raw_req_valid = 1'b1;
        raw_req_t = raw_t[next_raw];
      end
      raw_diff = now - raw_cur_arg2;
      case (raw_cur_mode)
        1: raw_ready = ($urandom_range(0, 1) == 0);
        2: raw_ready = (raw_sent < raw_cur_arg1) || !raw_diff[SidxW-1];
        3: raw_ready = ((cycle % raw_cur_arg1) < int'(raw_cur_arg2));
        default: raw_ready = 1'b1;
      endcase

      // A frame may wait for its first beat, a few frames for 2,000 cycles, and then it is taken
      // in every cycle.
      if (!in_frame && !offered && win_valid && (frames == 2 || frames == 7 || frames == 14)) begin
        hold_until = cycle + 2000;
      end
      win_ready = in_frame || (cycle >= hold_until && $urandom_range(0, 3) == 0);
      // A held frame starts in the cycle after the scrub reads the word its reader waits for.
      if (ready_hold && !in_frame) win_ready = 1'b0;
      if (ready_kick) win_ready = 1'b1;

      #1;
      if (pass_valid && pass_ready) begin
        taken = 1;
        $fwrite(accepts_fd, "%0d %0d %0d %0d\n", cycle, pass.id, pass.ch, pass.t);
        next_pass++;
      end
      if (win_valid && !in_frame && !offered) begin
        $fwrite(offers_fd, "%0d %0d\n", cycle, win.id);
        offered = 1;
      end
      if (in_frame && !win_valid) gaps++;
      if (win_valid && win_ready) begin
        ready_kick = 0;
        x_even = win.x_even;
        x_odd = win.x_odd;
        $fwrite(beats_fd, "%0d %0d %0d %0d %0d\n", cycle, win.id, win.last, x_even, x_odd);
        beats++;
        in_frame = !win.last;
        if (win.last) frames++;
        offered = 0;
      end
      if (stat_valid) begin
        baseline = stat.baseline;
        $fwrite(stats_fd, "%0d %0d %0d %0d %0d %0d\n", cycle, stat.id, baseline, stat.sat,
                stat.uncorr, stat.check_fail);
      end
      // A word read ahead of the output by more than the bound is an error here, since the
      // sink cannot see it.
      if (u_dut.rd_req[3] && u_dut.rd_gnt[3]) begin
        if (raw_granted >= RawAheadBeats / 2 &&
            raw_sent < 2 * raw_granted - RawAheadBeats + 1) begin
          if (raw_ahead_errors < 5) begin
            $display("tb_ring: raw word %0d read in cycle %0d after only %0d beats", raw_granted,
                     cycle, raw_sent);
          end
          raw_ahead_errors++;
        end
        if (raw_granted + 1 - raw_sent / 2 > raw_ahead_max) begin
          raw_ahead_max = raw_granted + 1 - raw_sent / 2;
        end
        $fwrite(raw_fd, "%0d read %0d %0d %0d\n", cycle, u_dut.rd_ch[3], u_dut.rd_addr[3], now);
        raw_granted++;
      end
      if (raw_req_valid && raw_req_ready) begin
        raw_taken = 1;
        $fwrite(raw_fd, "%0d accept %0d\n", cycle, raw_req_t);
        raw_cur_mode = raw_mode[next_raw];
        raw_cur_arg1 = raw_arg1[next_raw];
        raw_cur_arg2 = raw_arg2[next_raw];
        raw_granted  = 0;
        raw_sent     = 0;
        next_raw++;
      end
      if (raw_valid && raw_ready) begin
        $fwrite(raw_fd, "%0d beat %h %0d %h %h\n", cycle, raw.data, raw.last, raw_trailer.unc,
                raw_trailer.ovr);
        raw_sent++;
        raw_beats++;
      end
      if (!rst_n) begin
        raw_granted = 0;
        raw_sent = 0;
      end

      // port collisions, counted to show that the run covers them
      if (u_dut.u_win.rd_req_o && !u_dut.u_win.rd_gnt_i) win_blocked++;
      if (u_dut.u_pre.rd_req_o && !u_dut.u_pre.rd_gnt_i && u_dut.u_win.rd_gnt_i &&
          u_dut.u_win.rd_ch_o == u_dut.u_pre.rd_ch_o) begin
        pre_blocked++;
      end
      // port accesses for the model
      if (u_dut.u_win.rd_req_o) begin
        $fwrite(access_fd, "%0d w %0d %0d %0d\n", cycle, u_dut.u_win.rd_ch_o,
                u_dut.u_win.rd_addr_o, u_dut.u_win.rd_gnt_i);
      end
      if (u_dut.u_pre.rd_req_o) begin
        $fwrite(access_fd, "%0d p %0d %0d %0d\n", cycle, u_dut.u_pre.rd_ch_o,
                u_dut.u_pre.rd_addr_o, u_dut.u_pre.rd_gnt_i);
      end
      if (u_dut.u_scrub.rd_req_o) begin
        $fwrite(access_fd, "%0d s %0d %0d %0d\n", cycle, u_dut.u_scrub.rd_ch_o,
                u_dut.u_scrub.rd_addr_o, u_dut.u_scrub.rd_gnt_i);
      end
      for (int c = 0; c < NumCh; c++) begin
        if (ram_write[c])
          $fwrite(writes_fd, "%0d %0d %0d %h\n", cycle, c, ram_addr[c], ram_wdata[c]);
      end
      scrub_read = u_dut.u_scrub.rd_req_o && u_dut.u_scrub.rd_gnt_i;
      if (sync_wait && scrub_read && u_dut.u_scrub.rd_ch_o == ChW'(sync_ch) &&
          u_dut.u_scrub.rd_addr_o == RingAddrW'(sync_addr)) begin
        sync_wait = 0;
      end
      if (ready_hold && scrub_read && u_dut.u_scrub.rd_ch_o == ChW'(ready_ch) &&
          u_dut.u_scrub.rd_addr_o == RingAddrW'(ready_addr)) begin
        ready_hold = 0;
        ready_kick = 1;
      end

      log_pop = pop_try && log_valid;
      if (pop_try) begin
        $fwrite(log_fd, "%0d try %0d %0d %0d %0d\n", cycle, log_valid, log_entry.reader,
                log_entry.ch, log_entry.word);
      end
      if (int'(log_count) != last_count || int'(log_lost) != last_lost) begin
        $fwrite(log_fd, "%0d state %0d %0d\n", cycle, log_count, log_lost);
        last_count = int'(log_count);
        last_lost  = int'(log_lost);
      end

      if (cor) $fwrite(events_fd, "%0d cor\n", cycle);
      if (unc) $fwrite(events_fd, "%0d unc\n", cycle);
      if (overrun) $fwrite(events_fd, "%0d ovr\n", cycle);
      if (tmr_err) $fwrite(events_fd, "%0d tmr\n", cycle);
    end

    $fclose(beats_fd);
    $fclose(stats_fd);
    $fclose(accepts_fd);
    $fclose(offers_fd);
    $fclose(events_fd);
    $fclose(access_fd);
    $fclose(writes_fd);
    $fclose(stalls_fd);
    $fclose(upsets_fd);
    $fclose(log_fd);
    $fclose(raw_fd);
    $fclose(flushes_fd);
    dump_fd = $fopen("dump.txt", "w");
    for (int c = 0; c < NumCh; c++) begin
      for (int a = 0; a < RingWords; a++) $fwrite(dump_fd, "%0d %0d %h\n", c, a, peek(c, a));
    end
    $fclose(dump_fd);
    if (next_pass != num_passes) begin
      $display("tb_ring: only %0d of %0d passes accepted", next_pass, num_passes);
      errors++;
    end
    if (gaps != 0) begin
      $display("tb_ring: %0d gap cycles inside frames", gaps);
      errors++;
    end
    if (ready_hold) begin
      $display("tb_ring: a window hold never saw its scrub read");
      errors++;
    end
    if (next_flip != num_flips) begin
      $display("tb_ring: only %0d of %0d bit flips applied", next_flip, num_flips);
      errors++;
    end
    if (next_raw != num_raw) begin
      $display("tb_ring: only %0d of %0d raw readouts accepted", next_raw, num_raw);
      errors++;
    end
    if (raw_ahead_errors != 0) begin
      $display("tb_ring: %0d raw reads ahead of the bound", raw_ahead_errors);
      errors++;
    end
    $display("tb_ring: %0d raw beats, read-ahead at most %0d words", raw_beats, raw_ahead_max);
    if (next_flush != num_flushes) begin
      $display("tb_ring: only %0d of %0d flushes applied", next_flush, num_flushes);
      errors++;
    end
    if (next_upset != num_upsets) begin
      $display("tb_ring: only %0d of %0d register upsets applied", next_upset, num_upsets);
      errors++;
    end
    $display("tb_ring: %0d cycles, %0d rows, %0d passes, %0d beats, %0d flips", cycle, row,
             next_pass, beats, next_flip);
    $display("tb_ring: window reads held by a write %0d, pre-reads held by the window %0d",
             win_blocked, pre_blocked);
    if (win_blocked == 0 || pre_blocked == 0) begin
      $display("tb_ring: port collisions not covered");
      errors++;
    end
    if (errors != 0) $fatal(1, "tb_ring: FAIL");
    $display("tb_ring: simulation done");
    $finish;
  end

  // A started frame runs to its last beat without a gap.
  `LH_ASSERT(TbNoGap, (win_valid && win_ready && !win.last) |=> (win_valid || flush), clk, rst_n)

endmodule
