// Unit testbench of lh_ring, driven from prep.py files and checked by check.py.
`include "lh_assert.svh"

module tb_ring;
  import lh_pkg::*;

  localparam int unsigned MaxPasses = 64;
  localparam int unsigned MaxFlips = 512;

  logic clk;
  logic rst_n;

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

  always begin
    clk = 1'b0;
    #5;
    clk = 1'b1;
    #5;
  end

  lh_ring u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .smp_valid_i (smp_valid),
      .smp_i       (smp),
      .now_i       (now),
      .pass_valid_i(pass_valid),
      .pass_ready_o(pass_ready),
      .pass_i      (pass),
      .win_valid_o (win_valid),
      .win_ready_i (win_ready),
      .win_o       (win),
      .stat_valid_o(stat_valid),
      .stat_o      (stat),
      .lock_valid_i(lock_valid),
      .lock_sidx_i (lock_sidx),
      .overrun_o   (overrun),
      .cor_o       (cor),
      .unc_o       (unc)
  );

  // STIMULUS FILES
  int stim_fd, beats_fd, stats_fd, accepts_fd, offers_fd, events_fd;
  int pass_cycle[MaxPasses];
  int pass_id[MaxPasses];
  int pass_ch[MaxPasses];
  logic [SidxW-1:0] pass_t[MaxPasses];
  int num_passes;
  int flip_cycle[MaxFlips];
  int flip_ch[MaxFlips];
  int flip_addr[MaxFlips];
  int flip_index[MaxFlips];
  int num_flips;

  task automatic load_lists();
    int fd;
    int a, b, c;
    logic [31:0] d;
    fd = $fopen("passes.txt", "r");
    if (fd == 0) $fatal(1, "passes.txt missing");
    num_passes = 0;
    while ($fscanf(
        fd, "%h %h %h %h", a, b, c, d
    ) == 4) begin
      pass_cycle[num_passes] = a;
      pass_id[num_passes] = b;
      pass_ch[num_passes] = c;
      pass_t[num_passes] = d;
      num_passes++;
    end
    $fclose(fd);
    fd = $fopen("flips.txt", "r");
    if (fd == 0) $fatal(1, "flips.txt missing");
    num_flips = 0;
    while ($fscanf(
        fd, "%h %h %h %h", a, b, c, d
    ) == 4) begin
      flip_cycle[num_flips] = a;
      flip_ch[num_flips] = b;
      flip_addr[num_flips] = c;
      flip_index[num_flips] = int'(d);
      num_flips++;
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

  // DRIVER AND MONITOR
  // Inputs change on the falling edge. Outputs are logged a step later with the number of the
  // rising edge that samples them.
  int cycle;
  int next_pass;
  int next_flip;
  bit in_frame;
  bit offered;
  int gaps;
  int win_blocked;
  int pre_blocked;
  int beats;
  int frames;
  int hold_until;
  int errors;
  bit taken;
  logic signed [DiffW-1:0] x_even;  // struct members print wider than declared
  logic signed [DiffW-1:0] x_odd;
  logic signed [SampleW-1:0] baseline;

  initial begin
    logic r_rst, r_valid, r_sat, r_lock_valid;
    logic [ChW-1:0] r_ch;
    logic [SampleW-1:0] r_sample;
    logic [SidxW-1:0] r_sidx, r_lock;
    rst_n = 1'b0;
    smp_valid = 1'b0;
    smp = '0;
    now = '0;
    pass_valid = 1'b0;
    pass = '0;
    win_ready = 1'b0;
    lock_valid = 1'b0;
    lock_sidx = '0;
    load_lists();
    stim_fd = $fopen("stim.txt", "r");
    beats_fd = $fopen("beats.txt", "w");
    stats_fd = $fopen("stats.txt", "w");
    accepts_fd = $fopen("accepts.txt", "w");
    offers_fd = $fopen("offers.txt", "w");
    events_fd = $fopen("events.txt", "w");
    if (stim_fd == 0) $fatal(1, "stim.txt missing");
    cycle = 0;
    next_pass = 0;
    next_flip = 0;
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
      if ($fscanf(
              stim_fd,
              "%h %h %h %h %h %h %h %h",
              r_rst,
              r_valid,
              r_ch,
              r_sidx,
              r_sample,
              r_sat,
              r_lock_valid,
              r_lock
          ) != 8) begin
        break;
      end

      // inputs of this cycle
      rst_n = r_rst;
      smp_valid = r_valid;
      smp.ch = r_ch;
      smp.sidx = r_sidx;
      smp.sample = r_sample;
      smp.sat = r_sat;
      if (r_valid && r_ch == 0) now = r_sidx;
      lock_valid = r_lock_valid;
      lock_sidx  = r_lock;

      while (next_flip < num_flips && flip_cycle[next_flip] == cycle) begin
        flip(flip_ch[next_flip], flip_addr[next_flip], flip_index[next_flip]);
        next_flip++;
      end

      if (taken) pass_valid = 1'b0;
      taken = 0;
      if (!rst_n) begin
        pass_valid = 1'b0;
        in_frame = 0;
        offered = 0;
      end else if (!pass_valid && next_pass < num_passes && cycle >= pass_cycle[next_pass]) begin
        pass_valid = 1'b1;
        pass.id = PassIdW'(pass_id[next_pass]);
        pass.ch = ChW'(pass_ch[next_pass]);
        pass.t = pass_t[next_pass];
      end

      // A frame may wait for its first beat, a few frames for 2,000 cycles, and then it is taken
      // in every cycle.
      if (!in_frame && !offered && win_valid && (frames == 2 || frames == 7 || frames == 14)) begin
        hold_until = cycle + 2000;
      end
      win_ready = in_frame || (cycle >= hold_until && $urandom_range(0, 3) == 0);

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
        x_even = win.x_even;
        x_odd  = win.x_odd;
        $fwrite(beats_fd, "%0d %0d %0d %0d %0d\n", cycle, win.id, win.last, x_even, x_odd);
        beats++;
        in_frame = !win.last;
        if (win.last) frames++;
        offered = 0;
      end
      if (stat_valid) begin
        baseline = stat.baseline;
        $fwrite(stats_fd, "%0d %0d %0d %0d %0d\n", cycle, stat.id, baseline, stat.sat, stat.uncorr);
      end
      // port collisions, counted to show that the run covers them
      if (u_dut.u_win.rd_req_o && !u_dut.u_win.rd_gnt_i) win_blocked++;
      if (u_dut.u_pre.rd_req_o && !u_dut.u_pre.rd_gnt_i && u_dut.u_win.rd_gnt_i &&
          u_dut.u_win.rd_ch_o == u_dut.u_pre.rd_ch_o) begin
        pre_blocked++;
      end
      if (cor) $fwrite(events_fd, "%0d cor\n", cycle);
      if (unc) $fwrite(events_fd, "%0d unc\n", cycle);
      if (overrun) $fwrite(events_fd, "%0d ovr\n", cycle);
    end

    $fclose(beats_fd);
    $fclose(stats_fd);
    $fclose(accepts_fd);
    $fclose(offers_fd);
    $fclose(events_fd);
    if (next_pass != num_passes) begin
      $display("tb_ring: only %0d of %0d passes accepted", next_pass, num_passes);
      errors++;
    end
    if (gaps != 0) begin
      $display("tb_ring: %0d gap cycles inside frames", gaps);
      errors++;
    end
    $display("tb_ring: %0d cycles, %0d passes, %0d beats, %0d flips", cycle, next_pass, beats,
             next_flip);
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
  `LH_ASSERT(TbNoGap, (win_valid && win_ready && !win.last) |=> win_valid, clk, rst_n)

endmodule
