// Register upsets, forced check verdicts, store flips and the pass log for the upset tests.
`define LH_UPSET_TOP tb_top.u_dut.u_top

module lh_upset
  import lh_pkg::*;
(
    input logic        clk_i,
    input logic [63:0] cycle_i
);

`ifdef LH_UPSET
  import "DPI-C" function int lh_upset_size(
    input string name,
    output int elements
  );
  import "DPI-C" function int lh_upset_read(input string name);
  import "DPI-C" function int lh_upset_flip(
    input string name,
    input int element,
    input int bit_index
  );
`endif

  typedef enum int {
    ActFlip      = 0,  // register bit, a delay after the issue of a pass
    ActYbin      = 1,  // Re Y of one bin on its way to the inverse transform
    ActVerdict   = 2,  // check failure forced onto the result of a pass
    ActStore     = 3,  // store word bit at an absolute cycle
    ActPeek      = 4,  // store word logged at an absolute cycle
    ActFlipAt    = 5,  // register bit at an absolute cycle
    ActFlipClass = 6,  // register bit, a delay after the next classifier grant of the store
    ActFlipYbin  = 7,  // register bit at the Y beat of its pass whose bin the delay field holds
    ActStorePass = 8,  // store word bit, a delay after the issue of a pass
    ActStray     = 9   // forced stat and result, a delay after the issue of a pass
  } action_e;

  // ACTIONS FROM THE CASE
  int act_kind[$];
  int act_index[$];
  longint act_t[$];
  int act_ch[$];
  int act_attempt[$];
  longint act_delay[$];
  int act_arg1[$];
  int act_arg2[$];
  string act_name[$];
  logic act_done[$];
  longint act_due[$];  // absolute cycle, -1 while not scheduled
  int act_id[$];  // pass id once its pass is issued, -1 before
  int armed[$];  // actions that may fire now

  string case_dir;
  int log_fd;
  int pass_fd;

  // PASS TRACKING
  localparam longint OfferWatch = 24;  // cycles after a watchdog pulse in which offers are logged
  longint wdog_at = -OfferWatch - 1;
  logic in_flight[4] = '{default: 1'b0};  // taken, no result seen and no expiry since
  int newest_id = 0;
  logic stray_on = 1'b0;  // the stat and result nets carry a forced stray
  longint id_t[4];
  int id_ch[4];
  int id_attempt[4];
  int attempts[longint];

  function automatic longint pass_key(longint t, int ch);
    return (t << 4) | longint'(ch);
  endfunction

  // INVENTORY AND SETUP
  initial begin
    int fd;
    int kind;
    int index;
    longint t;
    int ch;
    int attempt;
    longint delay;
    int arg1;
    int arg2;
    string name;
`ifdef LH_UPSET
    string inventory;

    // a run that only lists register sizes ends here
    if ($value$plusargs("upset_inventory=%s", inventory)) begin
      int out_fd;
      int width;
      int elements;
      fd = $fopen(inventory, "r");
      if (fd == 0) $fatal(1, "TB_ERROR cannot open %s", inventory);
      out_fd = $fopen({inventory, ".sizes"}, "w");
      while ($fscanf(
          fd, "%s", name
      ) == 1) begin
        width = lh_upset_size(name, elements);
        $fdisplay(out_fd, "%s %0d %0d", name, width, elements);
      end
      $fclose(fd);
      $fclose(out_fd);
      $finish;
    end
`endif

    if (!$value$plusargs("case=%s", case_dir)) $fatal(1, "TB_ERROR no +case given");
    fd = $fopen({case_dir, "/tb_upsets.txt"}, "r");
`ifdef LH_UPSET
    if (fd == 0) $fatal(1, "TB_ERROR cannot open %s/tb_upsets.txt", case_dir);
`endif

    // without an action file the module stays idle
    if (fd != 0) begin
      while ($fscanf(
          fd, "%d %d %d %d %d %d %d %d %s", kind, index, t, ch, attempt, delay, arg1, arg2, name
      ) == 9) begin
`ifndef LH_UPSET
        if (!(kind inside {ActStore, ActPeek, ActStorePass}))
          $display("TB_ERROR upset %0d: action %0d needs the upset build", index, kind);
`endif
        act_kind.push_back(kind);
        act_index.push_back(index);
        act_t.push_back(t);
        act_ch.push_back(ch);
        act_attempt.push_back(attempt);
        act_delay.push_back(delay);
        act_arg1.push_back(arg1);
        act_arg2.push_back(arg2);
        act_name.push_back(name);
        act_done.push_back(1'b0);
        act_due.push_back((kind >= ActStore && kind < ActFlipClass) ? delay : -1);
        act_id.push_back(-1);
        if (kind >= ActStore && kind < ActFlipClass) armed.push_back(act_kind.size() - 1);
      end
      $fclose(fd);
      log_fd  = $fopen({case_dir, "/upset_log.txt"}, "w");
      pass_fd = $fopen({case_dir, "/passes.txt"}, "w");
      if (log_fd == 0 || pass_fd == 0) $fatal(1, "TB_ERROR cannot write the upset logs");

      // The monitor and the actions run only for a case with an action file, so that every
      // other run on the normal build pays nothing for them in each cycle.
      fork
        monitor_passes();
        run_actions();
      join_none
    end
  end

  // PASS MONITOR
  task automatic monitor_passes();
    forever begin
      @(posedge clk_i);
      if (tb_top.rst_n && `LH_UPSET_TOP.u_sched.wdog_o) begin
        $fdisplay(pass_fd, "W %0d", cycle_i);
        wdog_at = longint'(cycle_i);
        foreach (in_flight[i]) in_flight[i] = 1'b0;
      end
      if (`LH_UPSET_TOP.pass_valid && longint'(cycle_i) - wdog_at <= OfferWatch) begin
        $fdisplay(pass_fd, "O %0d", cycle_i);
      end
      if (`LH_UPSET_TOP.pass_valid && `LH_UPSET_TOP.pass_ready) begin
        longint key;
        int id;
        key = pass_key(longint'(`LH_UPSET_TOP.pass.t), int'(`LH_UPSET_TOP.pass.ch));
        id = int'(`LH_UPSET_TOP.pass.id);
        attempts[key] = attempts.exists(key) ? attempts[key] + 1 : 1;
        id_t[id] = longint'(`LH_UPSET_TOP.pass.t);
        id_ch[id] = int'(`LH_UPSET_TOP.pass.ch);
        id_attempt[id] = attempts[key];
        in_flight[id] = 1'b1;
        newest_id = id;
        $fdisplay(pass_fd, "P %0d %0d %0d %0d %0d", cycle_i, id, id_ch[id], id_t[id],
                  id_attempt[id]);
        foreach (act_kind[i]) begin
          if ((act_kind[i] <= ActVerdict || act_kind[i] >= ActFlipClass) && act_id[i] < 0
              && act_t[i] == id_t[id]
              && act_ch[i] == id_ch[id] && act_attempt[i] == id_attempt[id]) begin
            act_id[i] = id;
            if (act_kind[i] inside {ActFlip, ActStorePass, ActStray}) begin
              act_due[i] = longint'(cycle_i) + act_delay[i];
            end
            armed.push_back(i);
          end
        end
      end
      if (`LH_UPSET_TOP.stat_valid) begin
        $fdisplay(pass_fd, "S %0d %0d %0d %0d %0d %0d", cycle_i, `LH_UPSET_TOP.stat.id,
                  `LH_UPSET_TOP.stat.baseline, `LH_UPSET_TOP.stat.sat, `LH_UPSET_TOP.stat.uncorr,
                  `LH_UPSET_TOP.stat.check_fail);
      end
      if (`LH_UPSET_TOP.res_valid && !stray_on) in_flight[int'(`LH_UPSET_TOP.res.id)] = 1'b0;
      if (`LH_UPSET_TOP.res_valid) begin
        $fdisplay(pass_fd, "R %0d %0d %0d %0d %0d %0d %0d", cycle_i, `LH_UPSET_TOP.res.id,
                  `LH_UPSET_TOP.res.amp, `LH_UPSET_TOP.res.chi2, `LH_UPSET_TOP.res.peak,
                  `LH_UPSET_TOP.res.check_fail, `LH_UPSET_TOP.res.no_coef);
      end
      for (int j = armed.size() - 1; j >= 0; j--) begin
        if (act_done[armed[j]]) armed.delete(j);
      end
    end
  endtask

`ifdef LH_UPSET
  // FORCED NETS
  // A forced value is set at a falling edge and released at the next one. A beat that is not
  // taken in between is forced again later.
  lh_ybin_t ybin_forced;
  lh_of_result_t res_forced;
  int ybin_action = -1;
  int res_action = -1;
  logic ybin_taken;

  always @(posedge clk_i) begin
    if (ybin_action >= 0 && `LH_UPSET_TOP.ybin_valid && `LH_UPSET_TOP.ybin_ready) begin
      ybin_taken <= 1'b1;
    end
  end

  always @(negedge clk_i) begin
    if (ybin_action >= 0) begin
      release `LH_UPSET_TOP.ybin;
      if (ybin_taken) act_done[ybin_action] = 1'b1;
      ybin_action = -1;
    end else begin
      foreach (armed[j]) begin
        automatic int i = armed[j];
        if (act_kind[i] == ActYbin && !act_done[i] && act_id[i] >= 0
            && `LH_UPSET_TOP.ybin_valid && `LH_UPSET_TOP.ybin_ready
            && int'(`LH_UPSET_TOP.ybin.id) == act_id[i]
            && int'(`LH_UPSET_TOP.ybin.bin) == act_arg1[i] && ybin_action < 0) begin
          ybin_forced = `LH_UPSET_TOP.ybin;
          ybin_forced.re[act_arg2[i]] = ~ybin_forced.re[act_arg2[i]];
          $fdisplay(log_fd, "YBIN %0d %0d %0d %0d %0d %0d", act_index[i], cycle_i, act_arg1[i],
                    act_arg2[i], `LH_UPSET_TOP.ybin.re, ybin_forced.re);
          force `LH_UPSET_TOP.ybin = ybin_forced;
          ybin_taken  = 1'b0;
          ybin_action = i;
        end
      end
    end

    if (res_action >= 0) begin
      release `LH_UPSET_TOP.res;
      act_done[res_action] = 1'b1;
      res_action = -1;
    end else begin
      foreach (armed[j]) begin
        automatic int i = armed[j];
        if (act_kind[i] == ActVerdict && !act_done[i] && act_id[i] >= 0
            && `LH_UPSET_TOP.res_valid && int'(`LH_UPSET_TOP.res.id) == act_id[i]
            && res_action < 0) begin
          res_forced = `LH_UPSET_TOP.res;
          res_forced.check_fail = 1'b1;
          $fdisplay(log_fd, "VERDICT %0d %0d %0d %0d %0d", act_index[i], cycle_i, act_id[i],
                    act_ch[i], act_attempt[i]);
          force `LH_UPSET_TOP.res = res_forced;
          res_action = i;
        end
      end
    end
  end

  // STRAY STATS AND RESULTS
  // A chain starts in the first cycle from its due cycle in which neither a stat nor a result
  // is on its way to the scheduler. In every cycle of its mask (bit 0 is that first cycle) a
  // stat and a result of one pass id are forced, with every other field zero. The id is one
  // that is not in flight or, with every id in flight, that of the newest take, which is never
  // the oldest pass waiting for its result. Each stray is therefore an expiry unless the
  // scheduler ignores it, and no stray result can make a channel final.
  var type (`LH_UPSET_TOP.stat) stat_stray;
  var type (`LH_UPSET_TOP.res) res_stray;
  int stray_action = -1;
  int stray_id;
  longint stray_start;

  always @(negedge clk_i) begin
    // A released net keeps its forced value in this simulator until its driver next writes
    // it, so the valid nets are forced low before the release.
    if (stray_on) begin
      force `LH_UPSET_TOP.stat_valid = 1'b0;
      force `LH_UPSET_TOP.res_valid = 1'b0;
      release `LH_UPSET_TOP.stat_valid;
      release `LH_UPSET_TOP.stat;
      release `LH_UPSET_TOP.res_valid;
      release `LH_UPSET_TOP.res;
      stray_on = 1'b0;
    end

    if (stray_action < 0) begin
      foreach (armed[j]) begin
        automatic int i = armed[j];
        if (act_kind[i] == ActStray && !act_done[i] && act_due[i] >= 0
            && longint'(cycle_i) >= act_due[i] && stray_action < 0
            && !`LH_UPSET_TOP.stat_valid && !`LH_UPSET_TOP.res_valid) begin
          stray_action = i;
          stray_start  = longint'(cycle_i);
          stray_id     = newest_id;
          for (int k = 3; k >= 0; k--) begin
            if (!in_flight[k]) stray_id = k;
          end
        end
      end
    end

    if (stray_action >= 0) begin
      automatic longint step = longint'(cycle_i) - stray_start;
      if (step > 31) begin
        act_done[stray_action] = 1'b1;
        stray_action = -1;
      end else if (((act_arg2[stray_action] >> step) & 1) != 0) begin
        stat_stray = '0;
        stat_stray.id = stray_id;
        res_stray = '0;
        res_stray.id = stray_id;
        force `LH_UPSET_TOP.stat_valid = 1'b1;
        force `LH_UPSET_TOP.stat = stat_stray;
        force `LH_UPSET_TOP.res_valid = 1'b1;
        force `LH_UPSET_TOP.res = res_stray;
        stray_on = 1'b1;
        $fdisplay(log_fd, "STRAY %0d %0d %0d %0d", act_index[stray_action], cycle_i, step,
                  stray_id);
      end
    end
  end

  // Y BEATS AND CLASSIFIER GRANTS
  // These set the due cycle of a flip at a falling edge and run ahead of the flips of that
  // edge, so a flip due at a Y beat lands on it.
  function automatic void arm_on_beats();
    if (`LH_UPSET_TOP.ybin_valid && `LH_UPSET_TOP.ybin_ready) begin
      foreach (armed[j]) begin
        automatic int i = armed[j];
        if (act_kind[i] == ActFlipYbin && act_id[i] >= 0 && act_due[i] < 0
            && int'(`LH_UPSET_TOP.ybin.id) == act_id[i]
            && int'(`LH_UPSET_TOP.ybin.bin) == int'(act_delay[i])) begin
          act_due[i] = longint'(cycle_i);
        end
      end
    end

    // The first classifier grant after the issue of the named pass starts the delay, so the
    // flip lands inside the inference of that pass's event when the events are well apart.
`ifndef LH_PSD_R
    if (`LH_UPSET_TOP.u_cstore.cls_gnt_o) begin
      foreach (armed[j]) begin
        automatic int i = armed[j];
        if (act_kind[i] == ActFlipClass && act_id[i] >= 0 && act_due[i] < 0) begin
          act_due[i] = longint'(cycle_i) + act_delay[i];
          $fdisplay(log_fd, "GRANT %0d %0d", act_index[i], cycle_i);
        end
      end
    end
`endif
  endfunction

`endif

  // STORE WORDS
  // The store keeps word a in bank a / 2048 at row a % 2048.
  task automatic store_flip(input int unsigned address, input int unsigned bit_index);
    case (address / 2048)
      0: `LH_UPSET_TOP.u_cstore.u_mem.g_bank[0].u_ram.u_model.flip_bit(address % 2048, bit_index);
      1: `LH_UPSET_TOP.u_cstore.u_mem.g_bank[1].u_ram.u_model.flip_bit(address % 2048, bit_index);
      2: `LH_UPSET_TOP.u_cstore.u_mem.g_bank[2].u_ram.u_model.flip_bit(address % 2048, bit_index);
      3: `LH_UPSET_TOP.u_cstore.u_mem.g_bank[3].u_ram.u_model.flip_bit(address % 2048, bit_index);
      4: `LH_UPSET_TOP.u_cstore.u_mem.g_bank[4].u_ram.u_model.flip_bit(address % 2048, bit_index);
      5: `LH_UPSET_TOP.u_cstore.u_mem.g_bank[5].u_ram.u_model.flip_bit(address % 2048, bit_index);
      default:
      `LH_UPSET_TOP.u_cstore.u_mem.g_bank[6].u_ram.u_model.flip_bit(address % 2048, bit_index);
    endcase
  endtask

  function automatic logic [63:0] store_peek(input int unsigned address);
    case (address / 2048)
      0: return `LH_UPSET_TOP.u_cstore.u_mem.g_bank[0].u_ram.u_model.peek(address % 2048);
      1: return `LH_UPSET_TOP.u_cstore.u_mem.g_bank[1].u_ram.u_model.peek(address % 2048);
      2: return `LH_UPSET_TOP.u_cstore.u_mem.g_bank[2].u_ram.u_model.peek(address % 2048);
      3: return `LH_UPSET_TOP.u_cstore.u_mem.g_bank[3].u_ram.u_model.peek(address % 2048);
      4: return `LH_UPSET_TOP.u_cstore.u_mem.g_bank[4].u_ram.u_model.peek(address % 2048);
      5: return `LH_UPSET_TOP.u_cstore.u_mem.g_bank[5].u_ram.u_model.peek(address % 2048);
      default: return `LH_UPSET_TOP.u_cstore.u_mem.g_bank[6].u_ram.u_model.peek(address % 2048);
    endcase
  endfunction

  // FLIPS AND PEEKS
  task automatic run_actions();
    forever begin
      @(negedge clk_i);
`ifdef LH_UPSET
      arm_on_beats();
`endif
      foreach (armed[j]) begin
        automatic int i = armed[j];
        if (!act_done[i] && act_due[i] >= 0 && longint'(cycle_i) >= act_due[i]
            && act_kind[i] != ActStray) begin
          int old;
          act_done[i] = 1'b1;
          case (act_kind[i])
`ifdef LH_UPSET
            ActFlip, ActFlipAt, ActFlipClass, ActFlipYbin: begin
              // element -2 picks the entry of the pass id, for arrays kept per pass, and -3 the
              // entry at the read pointer beside a FIFO's storage, the next word to leave it
              if (act_arg1[i] == -2) act_arg1[i] = act_id[i];
              if (act_arg1[i] == -3) begin
                act_arg1[i] =
                    lh_upset_read({act_name[i].substr(0, act_name[i].len() - 6), "rd_ptr_q"});
              end
              old = lh_upset_flip(act_name[i], act_arg1[i], act_arg2[i]);
              if (old < 0)
                $display(
                    "TB_ERROR upset %0d: no bit %0d of %s[%0d]",
                    act_index[i],
                    act_arg2[i],
                    act_name[i],
                    act_arg1[i]
                );
              $fdisplay(log_fd, "FLIP %0d %0d %s %0d %0d %0d", act_index[i], cycle_i, act_name[i],
                        act_arg1[i], act_arg2[i], old);
            end
`endif
            ActStore, ActStorePass: begin
              store_flip(act_arg1[i], act_arg2[i]);
              $fdisplay(log_fd, "STORE %0d %0d %0d %0d", act_index[i], cycle_i, act_arg1[i],
                        act_arg2[i]);
            end
            ActPeek: begin
              $fdisplay(log_fd, "PEEK %0d %0d %0d %016x", act_index[i], cycle_i, act_arg1[i],
                        store_peek(act_arg1[i]));
            end
            default: ;
          endcase
        end
      end
    end
  endtask

  final begin
    if (log_fd != 0) $fclose(log_fd);
    if (pass_fd != 0) $fclose(pass_fd);
  end

endmodule

`undef LH_UPSET_TOP
