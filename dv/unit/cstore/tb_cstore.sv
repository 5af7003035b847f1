// Unit testbench of lh_cstore.
`timescale 1ns / 1ps

module tb_cstore;
  import lh_pkg::*;

  localparam int ChPayloadWords = 1027;
  localparam int ClassPayloadWords = 463;
  localparam int ScrubMaxWait = 4096;

  // CLOCK AND RESET
  logic clk = 1'b0;
  always #5 clk = ~clk;

  logic rst_async_n;
  logic rst_n;

  lh_rst_sync u_rst_sync (
      .clk_i (clk),
      .rst_ni(rst_async_n),
      .rst_no(rst_n)
  );

  // DUT
  logic rd_req;
  lh_cs_addr_t rd_addr;
  logic rd_gnt;
  logic rd_valid;
  logic [PayloadW-1:0] rd_data;
  logic rd_err;
  logic cls_req;
  lh_cs_addr_t cls_addr;
  logic cls_gnt;
  logic cls_valid;
  logic [PayloadW-1:0] cls_data;
  logic cls_err;
  logic hold_req;
  logic [SetIdW-1:0] hold_set;
  logic hold_done;
  logic hold_ok;
  logic release_req;
  logic [SetIdW-1:0] release_set;
  logic cmd_valid;
  lh_cs_cmd_t cmd;
  logic wr_valid;
  logic wr_ready;
  lh_cs_wr_t wr;
  lh_cs_status_t status;
  logic load_done;
  logic load_fail;
  logic cor;
  logic unc;

  lh_cstore #(
      .Variant(VariantC)
  ) u_dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .rd_req_i(rd_req),
      .rd_addr_i(rd_addr),
      .rd_gnt_o(rd_gnt),
      .rd_valid_o(rd_valid),
      .rd_data_o(rd_data),
      .rd_err_o(rd_err),
      .cls_req_i(cls_req),
      .cls_addr_i(cls_addr),
      .cls_gnt_o(cls_gnt),
      .cls_valid_o(cls_valid),
      .cls_data_o(cls_data),
      .cls_err_o(cls_err),
      .hold_req_i(hold_req),
      .hold_set_i(hold_set),
      .hold_done_o(hold_done),
      .hold_ok_o(hold_ok),
      .release_i(release_req),
      .release_set_i(release_set),
      .cmd_valid_i(cmd_valid),
      .cmd_i(cmd),
      .wr_valid_i(wr_valid),
      .wr_ready_o(wr_ready),
      .wr_i(wr),
      .status_o(status),
      .load_done_o(load_done),
      .load_fail_o(load_fail),
      .cor_o(cor),
      .unc_o(unc)
  );

  // -R instance, checked for the missing classifier set only
  logic r_hold_done;
  logic r_hold_ok;
  lh_cs_status_t r_status;
  logic r_rd_gnt;
  logic r_rd_valid;
  logic [PayloadW-1:0] r_rd_data;
  logic r_rd_err;
  logic r_cls_gnt;
  logic r_cls_valid;
  logic [PayloadW-1:0] r_cls_data;
  logic r_cls_err;
  logic r_wr_ready;
  logic r_load_done;
  logic r_load_fail;
  logic r_cor;
  logic r_unc;

  lh_cstore #(
      .Variant(VariantR)
  ) u_dut_r (
      .clk_i(clk),
      .rst_ni(rst_n),
      .rd_req_i(1'b0),
      .rd_addr_i('0),
      .rd_gnt_o(r_rd_gnt),
      .rd_valid_o(r_rd_valid),
      .rd_data_o(r_rd_data),
      .rd_err_o(r_rd_err),
      .cls_req_i(1'b0),
      .cls_addr_i('0),
      .cls_gnt_o(r_cls_gnt),
      .cls_valid_o(r_cls_valid),
      .cls_data_o(r_cls_data),
      .cls_err_o(r_cls_err),
      .hold_req_i(hold_req),
      .hold_set_i(hold_set),
      .hold_done_o(r_hold_done),
      .hold_ok_o(r_hold_ok),
      .release_i(1'b0),
      .release_set_i('0),
      .cmd_valid_i(1'b0),
      .cmd_i('0),
      .wr_valid_i(1'b0),
      .wr_ready_o(r_wr_ready),
      .wr_i('0),
      .status_o(r_status),
      .load_done_o(r_load_done),
      .load_fail_o(r_load_fail),
      .cor_o(r_cor),
      .unc_o(r_unc)
  );

  // standalone arbiter for the scrubber slot
  logic [4:0] arb_req;
  logic [4:0] arb_gnt;

  lh_cstore_arb #(
      .NumReq (5),
      .MaxWait(ScrubMaxWait)
  ) u_arb (
      .clk_i (clk),
      .rst_ni(rst_n),
      .req_i (arb_req),
      .gnt_o (arb_gnt)
  );

  // BOOKKEEPING
  int errors = 0;
  int checks = 0;

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("ERROR %0t: %s", $time, what);
    end
  endtask

  // REFERENCE DATA
  logic [PayloadW-1:0] set_a[ChPayloadWords];
  logic [PayloadW-1:0] set_b[ChPayloadWords];
  logic [PayloadW-1:0] set_cls[ClassPayloadWords];
  logic [31:0] crc_ref[3];

  // expected content of the store, by set and word
  logic [PayloadW-1:0] shadow[NumSets][ChSetWords];

  // READ MONITOR
  // Every granted filter or classifier read must return exactly CsRdLatency cycles later.
  typedef struct {
    int cycle;
    logic [PayloadW-1:0] data;
    bit known;
  } pending_t;

  int cycle = 0;
  pending_t rd_pending[$];
  pending_t cls_pending[$];
  int rd_returned = 0;
  int cls_returned = 0;
  bit expect_err = 1'b0;

  always @(posedge clk) begin
    pending_t p;
    if (!rst_n) begin
      rd_pending.delete();
      cls_pending.delete();
    end else begin
      if (rd_valid) begin
        if (rd_pending.size() == 0) begin
          check(1'b0, "filter read data without a grant");
        end else begin
          p = rd_pending.pop_front();
          check(cycle == p.cycle + CsRdLatency, $sformatf(
                "filter read returned after %0d cycles", cycle - p.cycle));
          if (p.known)
            check(rd_data == p.data, $sformatf(
                  "filter read data %013x, expected %013x", rd_data, p.data));
          check(rd_err == expect_err, "filter read error flag");
          rd_returned++;
        end
      end
      if (cls_valid) begin
        if (cls_pending.size() == 0) begin
          check(1'b0, "classifier read data without a grant");
        end else begin
          p = cls_pending.pop_front();
          check(cycle == p.cycle + CsRdLatency, "classifier read latency");
          if (p.known) check(cls_data == p.data, "classifier read data");
          cls_returned++;
        end
      end
      if (rd_req && rd_gnt) begin
        p.cycle = cycle;
        p.known = (rd_addr.word < ChSetWords);
        p.data  = shadow[rd_addr.set][rd_addr.word];
        rd_pending.push_back(p);
      end
      if (cls_req && cls_gnt) begin
        p.cycle = cycle;
        p.known = 1'b1;
        p.data  = shadow[cls_addr.set][cls_addr.word];
        cls_pending.push_back(p);
      end
      check(!(rd_gnt && cls_gnt), "two read grants in one cycle");
    end
    cycle++;
  end

  // PULSE MONITOR
  int done_count = 0;
  int fail_count = 0;
  int unc_count = 0;

  bit clocked_in_reset = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      // Flops that start with reset already low are first cleared at this edge.
      if (clocked_in_reset) begin
        check(
            !wr_ready && !rd_gnt && !cls_gnt && !hold_done && !rd_valid && !load_done && !load_fail,
            "store accepts or answers in reset");
      end
      clocked_in_reset = 1'b1;
    end else begin
      if (load_done) done_count++;
      if (load_fail) fail_count++;
      if (unc) unc_count++;
    end
  end

  // DRIVERS
  // Stimulus changes at the falling edge and outputs are sampled one step later.
  task automatic tick();
    @(negedge clk);
  endtask

  task automatic settle();
    #1;
  endtask

  task automatic send_cmd(input lh_cs_op_e op, input logic [SetIdW-1:0] set,
                          input logic [31:0] crc);
    tick();
    cmd_valid = 1'b1;
    cmd.op = op;
    cmd.set = set;
    cmd.crc = crc;
    tick();
    cmd_valid = 1'b0;
    cmd = '0;
  endtask

  // one word write, held until the store takes it; returns the cycles it waited
  task automatic write_word(input logic [SetWordW-1:0] word, input logic [PayloadW-1:0] payload,
                            output int waits);
    tick();
    wr_valid = 1'b1;
    wr.word = word;
    wr.payload = payload;
    settle();
    waits = 0;
    while (!wr_ready) begin
      tick();
      settle();
      waits++;
    end
    tick();
    wr_valid = 1'b0;
  endtask

  task automatic hold(input logic [SetIdW-1:0] set, output logic ok);
    tick();
    hold_req = 1'b1;
    hold_set = set;
    tick();
    hold_req = 1'b0;
    settle();
    check(hold_done, "hold_done not in the cycle after the request");
    ok = hold_ok;
  endtask

  task automatic release_hold(input logic [SetIdW-1:0] set);
    tick();
    release_req = 1'b1;
    release_set = set;
    tick();
    release_req = 1'b0;
  endtask

  task automatic wait_commit(output bit ok, output int cycles);
    int done_before;
    int fail_before;
    done_before = done_count;
    fail_before = fail_count;
    cycles = 0;
    while (done_count == done_before && fail_count == fail_before && cycles < 20000) begin
      tick();
      cycles++;
    end
    ok = (done_count == done_before + 1) && (fail_count == fail_before);
    check(cycles < 20000, "commit did not finish");
  endtask

  task automatic load_set(input logic [SetIdW-1:0] set, input int words,
                          ref logic [PayloadW-1:0] payload[]);
    int waits;
    send_cmd(CsOpBegin, set, '0);
    settle();
    check(
        status.loading_any && status.loading_set == set && status.loading[set] &&
              !status.valid[set] && status.load_ready && !status.begin_pending,
        $sformatf("status after begin of set %0d", set));
    for (int w = 0; w < words; w++) begin
      write_word(SetWordW'(w), payload[w], waits);
      shadow[set][w] = payload[w];
    end
  endtask

  task automatic status_expect(input logic [SetIdW-1:0] set, input bit valid, input bit loading,
                               input bit fail, input string what);
    settle();
    check(
        status.valid[set] == valid && status.loading[set] == loading &&
              status.commit_fail == fail && !status.commit_busy,
        $sformatf(
        "%s: valid %0b loading %0b fail %0b busy %0b",
        what,
        status.valid[set],
        status.loading[set],
        status.commit_fail,
        status.commit_busy
        ));
  endtask

  task automatic reset_dut();
    tick();
    rst_async_n = 1'b0;
    tick();
    rst_async_n = 1'b1;
    while (!rst_n) tick();
  endtask

  function automatic logic [CsCodeW-1:0] peek(input int set, input int word);
    int address;
    address = set * ChSetStride + word;
    case (address / 2048)
      0: return u_dut.u_mem.g_bank[0].u_ram.u_model.peek(address % 2048);
      1: return u_dut.u_mem.g_bank[1].u_ram.u_model.peek(address % 2048);
      2: return u_dut.u_mem.g_bank[2].u_ram.u_model.peek(address % 2048);
      3: return u_dut.u_mem.g_bank[3].u_ram.u_model.peek(address % 2048);
      4: return u_dut.u_mem.g_bank[4].u_ram.u_model.peek(address % 2048);
      5: return u_dut.u_mem.g_bank[5].u_ram.u_model.peek(address % 2048);
      default: return u_dut.u_mem.g_bank[6].u_ram.u_model.peek(address % 2048);
    endcase
  endfunction

  task automatic flip(input int set, input int word, input int bit_index);
    int address;
    address = set * ChSetStride + word;
    case (address / 2048)
      0: u_dut.u_mem.g_bank[0].u_ram.u_model.flip_bit(address % 2048, bit_index);
      1: u_dut.u_mem.g_bank[1].u_ram.u_model.flip_bit(address % 2048, bit_index);
      2: u_dut.u_mem.g_bank[2].u_ram.u_model.flip_bit(address % 2048, bit_index);
      3: u_dut.u_mem.g_bank[3].u_ram.u_model.flip_bit(address % 2048, bit_index);
      4: u_dut.u_mem.g_bank[4].u_ram.u_model.flip_bit(address % 2048, bit_index);
      5: u_dut.u_mem.g_bank[5].u_ram.u_model.flip_bit(address % 2048, bit_index);
      default: u_dut.u_mem.g_bank[6].u_ram.u_model.flip_bit(address % 2048, bit_index);
    endcase
  endtask

  // MAIN SEQUENCE
  logic ok;
  bit commit_ok;
  int cycles;
  int waits;
  logic [PayloadW-1:0] payload_a[];
  logic [PayloadW-1:0] payload_b[];
  logic [PayloadW-1:0] payload_cls[];

  initial begin
    // A falling edge before the first clock edge resets the synchronizer from any initial state.
    rst_async_n = 1'b1;
    #1;
    rst_async_n = 1'b0;
    $readmemh("set_a.hex", set_a);
    $readmemh("set_b.hex", set_b);
    $readmemh("set_cls.hex", set_cls);
    $readmemh("crc.hex", crc_ref);
    payload_a   = new[ChPayloadWords];
    payload_b   = new[ChPayloadWords];
    payload_cls = new[ClassPayloadWords];
    foreach (set_a[i]) payload_a[i] = set_a[i];
    foreach (set_b[i]) payload_b[i] = set_b[i];
    foreach (set_cls[i]) payload_cls[i] = set_cls[i];

    rd_req = 1'b0;
    rd_addr = '0;
    cls_req = 1'b0;
    cls_addr = '0;
    hold_req = 1'b0;
    hold_set = '0;
    release_req = 1'b0;
    release_set = '0;
    cmd_valid = 1'b0;
    cmd = '0;
    wr_valid = 1'b0;
    wr = '0;
    arb_req = '0;
    rst_async_n = 1'b0;
    repeat (3) tick();
    rst_async_n = 1'b1;

    // FIRST CYCLE AFTER RESET
    // A hold and a begin in the first cycle after reset: every set is invalid, the begin works.
    hold_req = 1'b1;
    hold_set = 4'd3;
    cmd_valid = 1'b1;
    cmd.op = CsOpBegin;
    cmd.set = 4'd3;
    while (!rst_n) tick();
    tick();
    hold_req  = 1'b0;
    cmd_valid = 1'b0;
    settle();
    check(hold_done && !hold_ok, "hold in the first cycle after reset");
    check(status.loading[3] && status.load_ready, "begin in the first cycle after reset lost");
    check(!r_status.valid[12] && status.valid == '0, "sets valid after reset");

    // LOAD AND COMMIT
    load_set(4'd3, ChPayloadWords, payload_a);
    send_cmd(CsOpCommit, 4'd3, crc_ref[0]);
    settle();
    check(status.commit_busy && !status.load_ready, "COMMIT_BUSY not set by the commit");
    wait_commit(commit_ok, cycles);
    check(commit_ok, "commit of a correct set failed");
    status_expect(4'd3, 1'b1, 1'b0, 1'b0, "after a good commit");
    check(peek(3, WordChCrc) == CsCodeW'(crc_ref[0]), "CRC word not written by the commit");
    $display("commit of a channel set: %0d cycles", cycles);

    // wrong CRC
    load_set(4'd5, ChPayloadWords, payload_b);
    send_cmd(CsOpCommit, 4'd5, crc_ref[1] ^ 32'h0000_0100);
    wait_commit(commit_ok, cycles);
    check(!commit_ok, "commit with a wrong CRC passed");
    status_expect(4'd5, 1'b0, 1'b0, 1'b1, "after a failed commit");

    // a word changed in the array after it was written must be caught by the read-back
    load_set(4'd5, ChPayloadWords, payload_b);
    flip(5, 700, 13);
    send_cmd(CsOpCommit, 4'd5, crc_ref[1]);
    wait_commit(commit_ok, cycles);
    check(!commit_ok, "commit passed over a word that differs from what was loaded");
    flip(5, 700, 13);
    send_cmd(CsOpBegin, 4'd5, '0);
    send_cmd(CsOpCommit, 4'd5, crc_ref[1]);
    wait_commit(commit_ok, cycles);
    check(commit_ok, "commit of set 5 after repair");
    status_expect(4'd5, 1'b1, 1'b0, 1'b0, "set 5 after repair");

    // classifier set
    load_set(4'd12, ClassPayloadWords, payload_cls);
    send_cmd(CsOpCommit, 4'd12, crc_ref[2]);
    wait_commit(commit_ok, cycles);
    check(commit_ok, "commit of the classifier set failed");
    check(peek(12, WordClassCrc) == CsCodeW'(crc_ref[2]), "classifier CRC word");
    status_expect(4'd12, 1'b1, 1'b0, 1'b0, "classifier set");

    // READ LATENCY, DATA AND PRIORITY
    run_read_checks();

    // HOLDS
    run_hold_checks();

    // WRITE BUFFER FULL
    run_write_buffer_checks();

    // UNCORRECTABLE WORD
    run_degrade_checks();

    // SCRUBBER SLOT
    run_arbiter_checks();

    // RESET IN MID-COMMIT
    run_reset_checks();

    // RANDOM HOLDS, BEGINS AND COMMITS AGAINST A SET MODEL
    run_random_checks();

    $display("tb_cstore: %0d checks, %0d errors", checks, errors);
    if (errors != 0) $fatal(1, "tb_cstore: FAIL");
    $display("tb_cstore: PASS");
    $finish;
  end

  task automatic run_read_checks();
    int issued;
    int returned_before;
    // back-to-back random reads, one per cycle
    returned_before = rd_returned;
    issued = 0;
    tick();
    for (int i = 0; i < 400; i++) begin
      rd_req = 1'b1;
      rd_addr.set = ($urandom_range(0, 1) == 0) ? 4'd3 : 4'd5;
      rd_addr.word = SetWordW'($urandom_range(0, ChPayloadWords - 1));
      tick();
      issued++;
    end
    rd_req = 1'b0;
    repeat (6) tick();
    check(rd_returned - returned_before == issued, "back-to-back reads lost");

    // filter and classifier in one cycle: the filter wins, the classifier waits
    tick();
    rd_req = 1'b1;
    rd_addr.set = 4'd3;
    rd_addr.word = 11'd17;
    cls_req = 1'b1;
    cls_addr.set = 4'd12;
    cls_addr.word = 11'd400;
    settle();
    check(rd_gnt && !cls_gnt, "filter read did not win over the classifier");
    tick();
    rd_req = 1'b0;
    settle();
    check(cls_gnt, "classifier read not granted once the filter is idle");
    tick();
    cls_req = 1'b0;
    repeat (5) tick();
    check(cls_returned == 1, "classifier read did not return");

    // a commit read-back yields to filter reads
    send_cmd(CsOpBegin, 4'd3, '0);
    send_cmd(CsOpCommit, 4'd3, crc_ref[0]);
    tick();
    rd_req = 1'b1;
    rd_addr.set = 4'd5;
    rd_addr.word = 11'd1;
    repeat (300) begin
      settle();
      check(rd_gnt && status.commit_busy, "filter read not granted during a commit read-back");
      tick();
    end
    rd_req = 1'b0;
    wait_commit(commit_ok, cycles);
    check(commit_ok && cycles >= ChPayloadWords, "commit after a stalled read-back");
  endtask

  task automatic run_hold_checks();
    logic ok2;
    // hold of a valid set, of an invalid one, and of a set beyond the store
    hold(4'd3, ok);
    check(ok, "hold of a valid set failed");
    hold(4'd4, ok);
    check(!ok, "hold of an invalid set succeeded");
    hold(4'd14, ok);
    check(!ok, "hold of set 14 succeeded");
    hold(4'd12, ok);
    check(ok, "hold of the classifier set failed in -C");
    check(!r_hold_ok, "hold of the classifier set succeeded in -R");
    release_hold(4'd12);

    // begin while held: valid clears at once, the load waits for the release
    hold(4'd3, ok2);
    check(ok2, "second hold of set 3");
    send_cmd(CsOpBegin, 4'd3, '0);
    settle();
    check(!status.valid[3] && status.begin_pending && !status.load_ready,
          "begin of a held set not pending");
    hold(4'd3, ok);
    check(!ok, "hold of a set with a pending begin succeeded");
    release_hold(4'd3);
    settle();
    check(status.begin_pending, "begin released while one hold remains");
    release_hold(4'd3);
    settle();
    check(!status.begin_pending && status.load_ready, "begin still pending after the release");
    send_cmd(CsOpCommit, 4'd3, crc_ref[0]);
    wait_commit(commit_ok, cycles);
    check(commit_ok, "commit after a pending begin");

    // hold and begin of one set in one cycle: the begin wins
    tick();
    hold_req = 1'b1;
    hold_set = 4'd5;
    cmd_valid = 1'b1;
    cmd.op = CsOpBegin;
    cmd.set = 4'd5;
    tick();
    hold_req  = 1'b0;
    cmd_valid = 1'b0;
    settle();
    check(hold_done && !hold_ok, "hold in the cycle of a begin succeeded");
    check(!status.valid[5] && status.loading[5] && !status.begin_pending && status.load_ready,
          "begin in the cycle of a hold");

    // hold of another set in the cycle of a begin is unaffected
    hold(4'd3, ok);
    check(ok, "hold of another set while set 5 loads");
    release_hold(4'd3);

    // begin of the set already loading restarts it
    send_cmd(CsOpBegin, 4'd5, '0);
    settle();
    check(status.loading[5] && status.load_ready, "restart of a load");
    send_cmd(CsOpCommit, 4'd5, crc_ref[1]);
    wait_commit(commit_ok, cycles);
    check(commit_ok, "commit after restart");
  endtask

  task automatic run_write_buffer_checks();
    int waited;
    int full_cycles;
    // filter reads occupy the port, so the buffer fills and wr_ready falls
    send_cmd(CsOpBegin, 4'd7, '0);
    tick();
    rd_req = 1'b1;
    rd_addr.set = 4'd3;
    rd_addr.word = 11'd5;
    full_cycles = 0;
    for (int w = 0; w < 6; w++) begin
      tick();
      wr_valid = 1'b1;
      wr.word = SetWordW'(w);
      wr.payload = PayloadW'(w * 1000 + 7);
      settle();
      while (!wr_ready) begin
        full_cycles++;
        if (full_cycles == 20) rd_req = 1'b0;
        tick();
        settle();
      end
      shadow[7][w] = PayloadW'(w * 1000 + 7);
    end
    tick();
    wr_valid = 1'b0;
    rd_req   = 1'b0;
    check(full_cycles == 20, $sformatf("write buffer full for %0d cycles, expected 20", full_cycles
          ));
    repeat (8) tick();
    for (int w = 0; w < 6; w++) begin
      check(peek(7, w) == CsCodeW'(shadow[7][w]), $sformatf("buffered word %0d", w));
    end
  endtask

  task automatic run_degrade_checks();
    int unc_before;
    send_cmd(CsOpCommit, 4'd7, '0);
    wait_commit(commit_ok, cycles);
    check(!commit_ok, "commit of a partly written set passed");
    unc_before = unc_count;
    // force the decoder verdict on one filter read of set 3
    tick();
    rd_req = 1'b1;
    rd_addr.set = 4'd3;
    rd_addr.word = 11'd9;
    tick();
    rd_req = 1'b0;
    tick();
    force u_dut.dec_unc = 1'b1;
    expect_err = 1'b1;
    tick();
    release u_dut.dec_unc;
    repeat (2) tick();
    expect_err = 1'b0;
    settle();
    check(unc_count == unc_before + 1, "unc_o not pulsed once");
    check(status.degraded[3] && status.valid[3], "uncorrectable word did not degrade its set");
    send_cmd(CsOpBegin, 4'd3, '0);
    settle();
    check(!status.degraded[3], "begin did not clear degraded");
    send_cmd(CsOpCommit, 4'd3, crc_ref[0]);
    wait_commit(commit_ok, cycles);
    check(commit_ok && !status.degraded[3], "reload after degrade");
  endtask

  task automatic run_arbiter_checks();
    int waited;
    tick();
    arb_req = 5'b10001;
    waited  = 0;
    settle();
    while (!arb_gnt[4] && waited < 2 * ScrubMaxWait) begin
      check(arb_gnt == 5'b00001, "top requester not granted");
      tick();
      settle();
      waited++;
    end
    check(waited == ScrubMaxWait - 1, $sformatf("scrubber slot after %0d cycles", waited));
    tick();
    settle();
    check(arb_gnt == 5'b00001, "top requester not granted after the scrubber slot");
    arb_req = 5'b11100;
    settle();
    check(arb_gnt == 5'b00100, "priority among writes, commit and scrubber");
    tick();
    arb_req = 5'b11000;
    settle();
    check(arb_gnt == 5'b01000, "commit read-back ahead of the scrubber");
    tick();
    arb_req = 5'b10000;
    settle();
    check(arb_gnt == 5'b10000, "scrubber alone not granted");
    tick();
    arb_req = '0;
  endtask

  task automatic run_reset_checks();
    // reset during a commit read-back: the set stays invalid, the array keeps its contents
    send_cmd(CsOpBegin, 4'd9, '0);
    send_cmd(CsOpCommit, 4'd9, 32'h0);
    repeat (200) tick();
    settle();
    check(status.commit_busy, "commit not busy before the reset");
    reset_dut();
    settle();
    check(status == '0, "status after reset");
    check(peek(3, 100) == CsCodeW'(shadow[3][100]), "array contents lost by reset");

    // a read in the first cycle after reset
    tick();
    rst_async_n = 1'b0;
    tick();
    rst_async_n = 1'b1;
    rd_req = 1'b1;
    rd_addr.set = 4'd3;
    rd_addr.word = 11'd100;
    while (!rst_n) begin
      settle();
      check(!rd_gnt, "read granted in reset");
      tick();
    end
    settle();
    check(rd_gnt, "read not granted in the first cycle after reset");
    tick();
    rd_req = 1'b0;
    repeat (4) tick();
    check(rd_pending.size() == 0, "read after reset did not return");
  endtask

  // Set state model written from the load protocol and the shared-resource rules. It is updated
  // when a request is driven, and the outcome of a commit is applied when the store reports it.
  task automatic run_random_checks();
    localparam int Cycles = 20000;
    bit m_valid[NumSets];
    bit m_loading[NumSets];
    int m_holds[NumSets];
    bit m_busy;
    bit m_fail;
    int m_set;
    bit m_commit_good;
    bit want_done;
    bit want_ok;
    int holds_ok = 0;
    int holds_refused = 0;
    int begins = 0;
    int commits_good = 0;
    int commits_bad = 0;
    int same_cycle = 0;
    int begins_pending = 0;
    logic [SetIdW-1:0] live_sets[3] = '{4'd3, 4'd5, 4'd12};

    foreach (m_valid[i]) begin
      m_valid[i]   = 1'b0;
      m_loading[i] = 1'b0;
      m_holds[i]   = 0;
    end
    m_busy = 1'b0;
    m_fail = 1'b0;
    m_set = 0;
    want_done = 1'b0;

    for (int t = 0; t < Cycles; t++) begin
      bit do_hold;
      bit do_release;
      bit do_begin;
      bit do_commit;
      int hs;
      int rs;
      int bs;
      bit pending;
      tick();
      settle();

      // commit outcome reported in this cycle
      if (load_done || load_fail) begin
        check(m_busy, "commit outcome without a commit");
        check(load_done == m_commit_good, $sformatf(
              "commit of set %0d: done %0b fail %0b", m_set, load_done, load_fail));
        m_valid[m_set] = load_done;
        m_loading[m_set] = 1'b0;
        m_fail = load_fail;
        m_busy = 1'b0;
      end

      // compare the store with the model
      if (want_done) begin
        check(hold_done && hold_ok == want_ok, $sformatf(
              "hold reply ok %0b, expected %0b", hold_ok, want_ok));
      end else begin
        check(!hold_done, "hold reply without a request");
      end
      pending = 1'b0;
      foreach (m_loading[i]) if (m_loading[i] && m_holds[i] != 0) pending = 1'b1;
      for (int i = 0; i < NumSets; i++) begin
        check(status.valid[i] == m_valid[i] && status.loading[i] == m_loading[i], $sformatf(
              "cycle %0d set %0d valid %0b loading %0b, model %0b %0b",
              t,
              i,
              status.valid[i],
              status.loading[i],
              m_valid[i],
              m_loading[i]
              ));
      end
      check(
          status.commit_busy == m_busy && status.commit_fail == m_fail &&
                status.begin_pending == pending &&
                status.load_ready == (status.loading_any && !pending && !m_busy),
          $sformatf(
          "cycle %0d load state busy %0b fail %0b pending %0b ready %0b",
          t,
          status.commit_busy,
          status.commit_fail,
          status.begin_pending,
          status.load_ready
          ));
      if (pending) begins_pending++;

      // new requests
      do_hold = ($urandom_range(0, 99) < 25);
      hs = ($urandom_range(0, 9) < 7) ? int'(live_sets[$urandom_range(0, 2)]) :
          $urandom_range(0, 13);
      if (do_hold && m_holds[hs] >= 4) do_hold = 1'b0;
      do_release = 1'b0;
      rs = $urandom_range(0, NumSets - 1);
      if (m_holds[rs] != 0 && $urandom_range(0, 99) < 30) do_release = 1'b1;
      do_begin = 1'b0;
      bs = live_sets[$urandom_range(0, 2)];
      if (!m_busy && $urandom_range(0, 99) < 2) begin
        if (!(m_loading[3] || m_loading[5] || m_loading[12]) || m_loading[bs]) do_begin = 1'b1;
      end
      if (do_begin && $urandom_range(0, 1) == 0) begin
        do_hold = 1'b1;
        hs = bs;
      end
      do_commit = 1'b0;
      if (!do_begin && !m_busy && m_loading[m_set] && !pending && $urandom_range(0, 99) < 3) begin
        do_commit = 1'b1;
      end

      hold_req = do_hold;
      hold_set = SetIdW'(hs);
      release_req = do_release;
      release_set = SetIdW'(rs);
      cmd_valid = do_begin || do_commit;
      cmd.op = do_begin ? CsOpBegin : CsOpCommit;
      cmd.set = SetIdW'(do_begin ? bs : m_set);
      if (do_commit) begin
        m_commit_good = ($urandom_range(0, 9) < 7);
        case (m_set)
          3: cmd.crc = m_commit_good ? crc_ref[0] : ~crc_ref[0];
          5: cmd.crc = m_commit_good ? crc_ref[1] : ~crc_ref[1];
          default: cmd.crc = m_commit_good ? crc_ref[2] : ~crc_ref[2];
        endcase
      end

      // model the requests of this cycle
      want_done = do_hold;
      want_ok = do_hold && hs < NumSets && m_valid[hs] && !m_loading[hs] && !(do_begin && bs == hs);
      if (do_hold && do_begin && bs == hs) same_cycle++;
      if (want_ok) begin
        m_holds[hs]++;
        holds_ok++;
      end else if (do_hold) begin
        holds_refused++;
      end
      if (do_release) m_holds[rs]--;
      if (do_begin) begin
        m_valid[bs] = 1'b0;
        m_loading[bs] = 1'b1;
        m_fail = 1'b0;
        m_set = bs;
        begins++;
      end
      if (do_commit) begin
        m_busy = 1'b1;
        if (m_commit_good) commits_good++;
        else commits_bad++;
      end
    end

    tick();
    hold_req = 1'b0;
    release_req = 1'b0;
    cmd_valid = 1'b0;
    check(
        begins > 15 && commits_good > 5 && commits_bad > 0 && same_cycle > 2 &&
              begins_pending > 100,
        "random sequence missed a case");
    $display(
        "random: %0d holds, %0d refused, %0d begins, %0d with a hold, %0d+%0d commits, %0d pending",
        holds_ok, holds_refused, begins, same_cycle, commits_good, commits_bad, begins_pending);
  endtask

endmodule
