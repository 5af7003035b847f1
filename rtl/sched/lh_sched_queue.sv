// Event queue with refusal runs, pile-up marking, start selection, window lock and record order.
`include "lh_assert.svh"

module lh_sched_queue
  import lh_pkg::*;
#(
    parameter  int unsigned ChargeW  = 9,
    parameter  int unsigned WorkW    = 16,
    parameter  int unsigned NumSlots = 2,
    localparam int unsigned SlotW    = (NumSlots > 1) ? $clog2(NumSlots) : 1,
    localparam int unsigned CountW   = QueueIdxW + 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [SidxW-1:0] now_i,
    input logic period_start_i,
    // arrivals
    input logic decide_admit_i,  // admission decided in this cycle
    input logic arr_valid_i,
    input logic arr_admit_i,
    input lh_event_t arr_evt_i,
    input logic [NumCh-1:0] arr_ch_en_i,
    input logic [ChargeW-1:0] arr_charge_i,
    input logic arr_pileup_i,
    input logic probe_valid_i,
    input logic [SidxW-1:0] probe_sidx_i,
    output logic queue_free_o,
    output logic queue_empty_o,
    output logic leave_valid_o,
    output logic [WorkW-1:0] leave_charge_o,
    // dispatch
    input logic disp_idle_i,
    output logic start_o,
    output logic [SlotW-1:0] start_slot_o,
    output logic slot_clear_o,  // the free slot of a start tried in this cycle may be cleared
    output logic [NumCh-1:0] start_ch_en_o,
    output logic [SidxW-1:0] start_t_o,
    output logic [ChargeW-1:0] start_charge_o,
    output logic stop_o,
    output logic [SlotW-1:0] stop_slot_o,
    input logic [NumSlots-1:0] slot_done_i,
    input lh_ch_result_t slot_ch_i[NumSlots][NumCh],
    // ring lock
    output logic lock_valid_o,
    output logic [SidxW-1:0] lock_sidx_o,
    input logic overrun_i,
    // records
    output logic rec_valid_o,
    input logic rec_ready_i,
    output lh_rec_hdr_t rec_hdr_o,
    output lh_ch_result_t rec_ch_o[NumCh],
    output logic seq_mismatch_o,
    output logic ptr_mismatch_o
);

  localparam int unsigned RunW = 32;

  // ENTRIES
  logic [QueueDepth-1:0] used_q;
  logic [QueueDepth-1:0] has_event_q;
  logic [QueueDepth-1:0] pileup_q;
  logic [QueueDepth-1:0] started_q;
  logic [QueueDepth-1:0] late_q;
  logic [QueueDepth-1:0] overrun_q;  // overrun before start
  logic [SidxW-1:0] t_q[QueueDepth];
  logic [TsW-1:0] ts_q[QueueDepth];
  logic [NumCh-1:0] fired_q[QueueDepth];
  logic [NumCh-1:0] ch_en_q[QueueDepth];
  logic [ChargeW-1:0] charge_q[QueueDepth];
  logic [SlotW-1:0] slot_q[QueueDepth];
  logic [RunW-1:0] run_count_q[QueueDepth];
  logic [SidxW-1:0] run_t_q[QueueDepth];
  logic [TsW-1:0] run_ts_q[QueueDepth];
  logic [SidxW-1:0] lo_q[QueueDepth];  // T - 512, the lock value of the entry

  // POINTERS
  logic [QueueIdxW-1:0] head_q;
  logic [QueueDepth-1:0] head_sel_q;  // one-hot copy of head_q
  logic [QueueIdxW-1:0] tail_q;
  logic [QueueIdxW-1:0] open_q;  // next entry to start
  logic [CountW-1:0] count_q;
  logic [CountW-1:0] open_count_q;
  logic out_event_done_q;  // event record of the head taken
  logic [RunW-1:0] out_run_q;  // next run record of the head
  logic [NumSlots-1:0] slot_busy_q;

  logic [QueueIdxW-1:0] last_idx;
  assign last_idx = tail_q - 1'b1;

  // DONE STATE
  logic [QueueDepth-1:0] entry_done;

  always_comb begin
    for (int i = 0; i < QueueDepth; i++) begin
      entry_done[i] = !has_event_q[i] || late_q[i] || overrun_q[i] ||
          (started_q[i] && (slot_done_i[slot_q[i]] ||
                            ((QueueIdxW'(i) == head_q) && out_event_done_q)));
    end
  end

  // HEAD SELECT COPIES
  // The one-hot head select is kept in many copies, and each drives at most SelLoads bits of the
  // head fields. Every copy rotates its own bits, so that synthesis cannot merge the copies.
  localparam int unsigned SelLoads = 16;
  localparam int unsigned HeadW = 2 * SidxW + 2 * TsW + RunW + NumCh + SlotW + 5;
  localparam int unsigned FieldCopies = (HeadW + SelLoads - 1) / SelLoads;
  localparam int unsigned NextCopies = (SidxW + SelLoads - 1) / SelLoads;
  localparam int unsigned ChCopy = FieldCopies + NextCopies;  // first of one copy per channel
  localparam int unsigned LockCopy = ChCopy + NumCh;
  localparam int unsigned SelCopies = LockCopy + 1;

  logic [QueueDepth-1:0] sel_copy[SelCopies];

  // HEAD FIELDS
  logic [SidxW-1:0] head_t;
  logic [TsW-1:0] head_ts;
  logic [NumCh-1:0] head_fired;
  logic [SidxW-1:0] head_run_t;
  logic [TsW-1:0] head_run_ts;
  logic [RunW-1:0] head_run_count;
  logic [SlotW-1:0] head_slot;
  logic head_has_event;
  logic head_started;
  logic head_late;
  logic head_overrun;
  logic head_pileup;
  logic [FieldCopies*SelLoads-1:0] entry_fields[QueueDepth];
  logic [FieldCopies*SelLoads-1:0] head_fields;

  always_comb begin
    head_fields = '0;
    for (int i = 0; i < QueueDepth; i++) begin
      entry_fields[i] = (FieldCopies * SelLoads)'({has_event_q[i], started_q[i], late_q[i],
                                                  overrun_q[i], pileup_q[i], slot_q[i],
                                                  fired_q[i], run_count_q[i], run_t_q[i],
                                                  run_ts_q[i], t_q[i], ts_q[i]});
      for (int k = 0; k < FieldCopies; k++) begin
        head_fields[k*SelLoads+:SelLoads] = head_fields[k*SelLoads+:SelLoads] |
            ({SelLoads{sel_copy[k][i]}} & entry_fields[i][k*SelLoads+:SelLoads]);
      end
    end
  end

  assign {head_has_event, head_started, head_late, head_overrun, head_pileup, head_slot,
          head_fired, head_run_count, head_run_t, head_run_ts, head_t, head_ts} =
      head_fields[HeadW-1:0];

  // ARRIVAL
  logic alloc;
  logic join_run;
  logic join_head;

  assign queue_empty_o = (count_q == '0);
  assign alloc = arr_valid_i && (arr_admit_i || (count_q == '0));
  assign join_run = arr_valid_i && !arr_admit_i && (count_q != '0);
  assign join_head = join_run && (last_idx == head_q);

  // RECORD OUTPUT
  // The head record is copied into the output register and the queue moves on only when the
  // output handshake completes. The next record is loaded in the cycle after, so every record
  // is followed by one idle cycle.
  logic settled_q;
  // The entry behind the head may be written in the cycle its compare is taken, which then sees
  // an old T. Such an entry cannot be ready in the next cycle, so the stale result is never used.
  logic settled_next_q;
  logic [QueueIdxW-1:0] settled_idx_q;
  logic head_settled;
  logic event_part;
  logic event_ready;
  logic head_ready;
  logic out_valid_q;
  logic out_event_q;  // the output register holds the event part of the head
  logic load;
  logic handshake;
  logic free_head;

  assign head_settled = ((settled_idx_q == head_q) && settled_q) ||
      ((settled_idx_q + 1'b1 == head_q) && settled_next_q);
  assign event_part = head_has_event && !out_event_done_q;
  assign event_ready = head_late || (head_settled &&
      (head_overrun || (head_started && slot_done_i[head_slot])));
  assign head_ready = (count_q != '0) && (!event_part || event_ready);
  assign load = head_ready && !out_valid_q;
  assign handshake = out_valid_q && rec_ready_i;
  assign free_head = handshake && !join_head &&
      (event_part ? (head_run_count == '0) : (out_run_q + 1'b1 == head_run_count));

  // QUEUE SPACE
  // Queue space for the next decision is registered from the count after this cycle and from
  // the decision of this cycle, which allocates in the next one. The admission compare then
  // starts from a flop, and the alloc net with its write enables stays off its path.
  logic free_q;
  logic [CountW-1:0] count_next;

  assign count_next = count_q + CountW'(alloc) - CountW'(free_head);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q <= 1'b1;
    end else begin
      free_q <= decide_admit_i ? (count_next < CountW'(QueueDepth - 1)) :
          (count_next < CountW'(QueueDepth));
    end
  end

  assign queue_free_o = free_q;

  // RECORD SETTLING
  // A mark reaches the queue up to 8 * 15 + 16 periods after its firing, later than the start
  // lag allows for. An event record is therefore held until period T + 1672, so that every
  // mark of its window has been compared.
  localparam int unsigned MarkLag = 8 * ((1 << CoincW) - 1) + 16;
  localparam int unsigned SettleLag = WinLen - WinPre + MarkLag;

  logic [QueueDepth-1:0] next_sel;
  logic [SidxW-1:0] next_t;
  logic [SidxW-1:0] settle_diff;
  logic [SidxW-1:0] settle_next_diff;

  assign next_sel = {head_sel_q[QueueDepth-2:0], head_sel_q[QueueDepth-1]};

  logic [NextCopies*SelLoads-1:0] next_t_wide;

  always_comb begin
    next_t_wide = '0;
    for (int i = 0; i < QueueDepth; i++) begin
      for (int k = 0; k < NextCopies; k++) begin
        next_t_wide[k*SelLoads+:SelLoads] = next_t_wide[k*SelLoads+:SelLoads] |
            ({SelLoads{sel_copy[FieldCopies+k][(i+QueueDepth-1)%QueueDepth]}} &
             SelLoads'(t_q[i] >> (k * SelLoads)));
      end
    end
  end

  assign next_t = next_t_wide[SidxW-1:0];

  assign settle_diff = now_i - head_t - SidxW'(SettleLag);
  assign settle_next_diff = now_i - next_t - SidxW'(SettleLag);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settled_q <= 1'b0;
      settled_next_q <= 1'b0;
      settled_idx_q <= '0;
    end else begin
      settled_q <= !settle_diff[SidxW-1];
      settled_next_q <= !settle_next_diff[SidxW-1];
      settled_idx_q <= head_q;
    end
  end

  // PILE-UP
  // An arrival still in the admission register is compared here too, because it reaches the
  // entries one cycle after the probe.
  logic [QueueDepth-1:0] pileup_hit;
  logic [SidxW-1:0] probe_diff[QueueDepth];
  logic [SidxW-1:0] probe_arr_diff;
  logic arr_hit;
  logic head_hit;

  always_comb begin
    for (int i = 0; i < QueueDepth; i++) begin
      probe_diff[i] = probe_sidx_i - t_q[i];
      pileup_hit[i] = probe_valid_i && used_q[i] && has_event_q[i] &&
          (probe_diff[i] < SidxW'(WinLen)) &&
          !(out_valid_q && out_event_q && (QueueIdxW'(i) == head_q));
    end
  end

  assign probe_arr_diff = probe_sidx_i - arr_evt_i.t;
  assign arr_hit = probe_valid_i && (probe_arr_diff < SidxW'(WinLen));
  assign head_hit = |(pileup_hit & sel_copy[FieldCopies-1]);

  // OVERRUN
  // The ring registers its lock compare, so overrun_i belongs to the lock published one cycle
  // earlier. Using the current one could flag the next event when the lock has just moved.
  logic [QueueIdxW-1:0] lock_pub_q;
  logic lock_valid_q;
  logic [QueueIdxW-1:0] hit_idx_q;  // lock seen by the ring write that raised overrun_i
  logic hit_valid_q;
  logic overrun_hit;
  logic overrun_waiting;
  logic overrun_started;

  assign overrun_hit = overrun_i && hit_valid_q && !entry_done[hit_idx_q];
  assign overrun_waiting = overrun_hit && !started_q[hit_idx_q];
  assign overrun_started = overrun_hit && started_q[hit_idx_q];
  assign stop_o = overrun_started;
  assign stop_slot_o = slot_q[hit_idx_q];

  // START
  // Starts are tried once per period, in the cycle after the period opens, with compares
  // registered in the opening cycle.
  logic open_valid;
  logic open_skip;
  logic eval_q;
  logic [QueueIdxW-1:0] eval_idx_q;
  logic opened_q;
  logic late_at_start_q;
  logic [SidxW-1:0] opened_diff;
  logic [SidxW-1:0] late_diff;
  logic slot_free;
  logic [SlotW-1:0] free_slot;
  logic start_ready;
  logic start_go;
  logic open_advance;

  assign open_valid  = (open_count_q != '0);
  assign open_skip   = open_valid && (!has_event_q[open_q] || overrun_q[open_q]);
  assign opened_diff = now_i - t_q[open_q] - SidxW'(StartLag);
  assign late_diff   = now_i + SidxW'(charge_q[open_q]) - t_q[open_q] - SidxW'(DeadlineLag);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eval_q <= 1'b0;
      eval_idx_q <= '0;
      opened_q <= 1'b0;
      late_at_start_q <= 1'b0;
    end else begin
      eval_q <= period_start_i && open_valid && !open_skip;
      eval_idx_q <= open_q;
      opened_q <= !opened_diff[SidxW-1];
      late_at_start_q <= !late_diff[SidxW-1];
    end
  end

  always_comb begin
    slot_free = 1'b0;
    free_slot = '0;
    for (int s = NumSlots - 1; s >= 0; s--) begin
      if (!slot_busy_q[s]) begin
        slot_free = 1'b1;
        free_slot = SlotW'(s);
      end
    end
  end

  assign start_ready = eval_q && open_valid && !open_skip && (eval_idx_q == open_q) &&
      opened_q && disp_idle_i;
  assign start_go = start_ready && (late_at_start_q || slot_free) &&
      !(overrun_waiting && (hit_idx_q == open_q));
  assign start_o = start_go && !late_at_start_q;
  assign start_slot_o = free_slot;

  // The dispatcher clears the results of the free slot without waiting for the overrun that
  // can still cancel the start, because that clear loads every cell of the slot. A free slot
  // is never read, so clearing it for a start that does not happen changes no record.
  assign slot_clear_o = start_ready && slot_free && !late_at_start_q;
  assign start_ch_en_o = ch_en_q[open_q];
  assign start_t_o = t_q[open_q];
  assign start_charge_o = charge_q[open_q];
  assign open_advance = open_skip || start_go;

  assign leave_valid_o = start_go || overrun_waiting;
  assign leave_charge_o = (start_go ? WorkW'(charge_q[open_q]) : '0) +
      (overrun_waiting ? WorkW'(charge_q[hit_idx_q]) : '0);

  // LOCK
  // The oldest unfinished entry is found in one step from the head, so a run of finished
  // entries never leaves the lock invalid in between. The search is done on one-hot vectors and
  // the lock value of every entry is stored at arrival, so no adder follows the pick. With no
  // unfinished entry the head is published, which the ring ignores while the lock is invalid.
  logic [QueueDepth-1:0] unfinished;
  logic [QueueDepth-1:0] from_head;
  logic [QueueDepth-1:0] search;
  logic [QueueDepth-1:0] first_sel;
  logic [QueueDepth-1:0] oldest_sel;
  logic [QueueIdxW-1:0] oldest_idx;
  logic [SidxW-1:0] oldest_lo;

  assign unfinished = used_q & ~entry_done;

  always_comb begin
    for (int i = 0; i < QueueDepth; i++) begin
      from_head[i] = (QueueIdxW'(i) >= head_q);
    end
    search = ((unfinished & from_head) != '0) ? (unfinished & from_head) : unfinished;
    first_sel = search & (~search + 1'b1);
    oldest_sel = (unfinished != '0) ? first_sel : sel_copy[LockCopy];
    oldest_idx = '0;
    oldest_lo  = '0;
    for (int i = 0; i < QueueDepth; i++) begin
      if (oldest_sel[i]) begin
        oldest_idx = oldest_idx | QueueIdxW'(i);
        oldest_lo  = oldest_lo | lo_q[i];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_valid_q <= 1'b0;
      lock_pub_q   <= '0;
      hit_valid_q  <= 1'b0;
      hit_idx_q    <= '0;
      lock_sidx_o  <= '0;
    end else begin
      lock_valid_q <= (unfinished != '0);
      lock_pub_q   <= oldest_idx;
      hit_valid_q  <= lock_valid_q;
      hit_idx_q    <= lock_pub_q;
      lock_sidx_o  <= oldest_lo;
    end
  end

  assign lock_valid_o = lock_valid_q;

  // POINTER UPDATE
  for (genvar k = 0; k < SelCopies; k++) begin : g_sel
    logic [QueueDepth-1:0] copy_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        copy_q <= QueueDepth'(1);
      end else if (free_head) begin
        copy_q <= {copy_q[QueueDepth-2:0], copy_q[QueueDepth-1]};
      end
    end

    assign sel_copy[k] = copy_q;
  end

  // VOTED POINTERS
  // The pointers, counts and output position decide which record leaves next, so a single
  // upset could lose or repeat records. They are triple-voted and written back every cycle.
  localparam int unsigned PtrStateW = 3 * QueueIdxW + 2 * CountW + 1 + RunW;

  logic [QueueIdxW-1:0] head_d;
  logic [QueueIdxW-1:0] tail_d;
  logic [QueueIdxW-1:0] open_d;
  logic [CountW-1:0] open_count_d;
  logic out_event_done_d;
  logic [RunW-1:0] out_run_d;

  always_comb begin
    head_d = head_q;
    tail_d = tail_q;
    open_d = open_q;
    open_count_d = open_count_q + CountW'(alloc) - CountW'(open_advance);
    out_event_done_d = out_event_done_q;
    out_run_d = out_run_q;
    if (alloc) begin
      tail_d = tail_q + 1'b1;
    end
    if (open_advance) begin
      open_d = open_q + 1'b1;
    end
    if (free_head) begin
      head_d = head_q + 1'b1;
      out_event_done_d = 1'b0;
      out_run_d = '0;
    end else if (handshake && event_part) begin
      out_event_done_d = 1'b1;
    end else if (handshake) begin
      out_run_d = out_run_q + 1'b1;
    end
  end

  lh_tmr_reg #(
      .Width(PtrStateW),
      .ResetValue('0)
  ) u_ptr (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .we_i(1'b1),
      .wdata_i({head_d, tail_d, open_d, count_next, open_count_d, out_event_done_d, out_run_d}),
      .q_o({head_q, tail_q, open_q, count_q, open_count_q, out_event_done_q, out_run_q}),
      .mismatch_o(ptr_mismatch_o)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_sel_q <= QueueDepth'(1);
      slot_busy_q <= '0;
    end else begin
      if (free_head) begin
        head_sel_q <= next_sel;
      end

      for (int s = 0; s < NumSlots; s++) begin
        if (start_o && (free_slot == SlotW'(s))) begin
          slot_busy_q[s] <= 1'b1;
        end else if (handshake && event_part && head_started && (head_slot == SlotW'(s))) begin
          slot_busy_q[s] <= 1'b0;
        end
      end
    end
  end

  // ENTRY UPDATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q <= '0;
      has_event_q <= '0;
      pileup_q <= '0;
      started_q <= '0;
      late_q <= '0;
      overrun_q <= '0;
    end else begin
      for (int i = 0; i < QueueDepth; i++) begin
        if (alloc && (tail_q == QueueIdxW'(i))) begin
          used_q[i] <= 1'b1;
          has_event_q[i] <= arr_admit_i;
          pileup_q[i] <= arr_pileup_i || arr_hit;
          started_q[i] <= 1'b0;
          late_q[i] <= 1'b0;
          overrun_q[i] <= 1'b0;
        end else begin
          if (free_head && (head_q == QueueIdxW'(i))) begin
            used_q[i] <= 1'b0;
          end
          if (pileup_hit[i]) begin
            pileup_q[i] <= 1'b1;
          end
          if (start_go && (open_q == QueueIdxW'(i))) begin
            started_q[i] <= !late_at_start_q;
            late_q[i] <= late_at_start_q;
          end
          if (overrun_waiting && (hit_idx_q == QueueIdxW'(i))) begin
            overrun_q[i] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < QueueDepth; i++) begin
        t_q[i] <= '0;
        ts_q[i] <= '0;
        fired_q[i] <= '0;
        ch_en_q[i] <= '0;
        charge_q[i] <= '0;
        slot_q[i] <= '0;
        run_count_q[i] <= '0;
        run_t_q[i] <= '0;
        run_ts_q[i] <= '0;
        lo_q[i] <= '0 - SidxW'(WinPre);
      end
    end else begin
      for (int i = 0; i < QueueDepth; i++) begin
        if (alloc && (tail_q == QueueIdxW'(i))) begin
          t_q[i] <= arr_evt_i.t;
          ts_q[i] <= arr_evt_i.ts;
          fired_q[i] <= arr_evt_i.fired;
          ch_en_q[i] <= arr_ch_en_i;
          charge_q[i] <= arr_charge_i;
          run_count_q[i] <= arr_admit_i ? '0 : RunW'(1);
          run_t_q[i] <= arr_evt_i.t;
          run_ts_q[i] <= arr_evt_i.ts;
          lo_q[i] <= arr_evt_i.t - SidxW'(WinPre);
        end else if (join_run && (last_idx == QueueIdxW'(i))) begin
          run_count_q[i] <= run_count_q[i] + 1'b1;
          if (run_count_q[i] == '0) begin
            run_t_q[i]  <= arr_evt_i.t;
            run_ts_q[i] <= arr_evt_i.ts;
          end
        end
        if (start_o && (open_q == QueueIdxW'(i))) begin
          slot_q[i] <= free_slot;
        end
      end
    end
  end

  // DESCRIPTOR
  // The record counter and its successor are loaded in the cycle after the handshake, and a
  // record loaded in that cycle takes the successor. A counter enabled by the handshake failed
  // setup from rec_ready_i, because synthesis put the enable at the start of the carry chain.
  logic [SeqW-1:0] out_seq_q;
  logic [SeqW-1:0] out_seq_plus_q;  // out_seq_q + 1
  logic [SeqW-1:0] out_seq;
  logic sent_q;  // handshake in the previous cycle
  logic sent_mismatch;
  logic out_seq_mismatch;
  logic out_seq_plus_mismatch;

  lh_tmr_reg #(
      .Width(1),
      .ResetValue(1'b0)
  ) u_out_sent (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .we_i(1'b1),
      .wdata_i(handshake),
      .q_o(sent_q),
      .mismatch_o(sent_mismatch)
  );

  lh_tmr_reg #(
      .Width(SeqW),
      .ResetValue('0)
  ) u_out_seq (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .we_i(sent_q),
      .wdata_i(out_seq_plus_q),
      .q_o(out_seq_q),
      .mismatch_o(out_seq_mismatch)
  );

  lh_tmr_reg #(
      .Width(SeqW),
      .ResetValue(SeqW'(1))
  ) u_out_seq_plus (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .we_i(sent_q),
      .wdata_i(out_seq_plus_q + 1'b1),
      .q_o(out_seq_plus_q),
      .mismatch_o(out_seq_plus_mismatch)
  );

  assign out_seq = sent_q ? out_seq_plus_q : out_seq_q;
  assign seq_mismatch_o = sent_mismatch || out_seq_mismatch || out_seq_plus_mismatch;

  lh_rec_hdr_t hdr_d;
  lh_ch_result_t ch_d[NumCh];
  logic record_event;
  logic retried;

  assign record_event = event_part && !head_late;

  // Every channel picks its slot and flags with its own select copy, because each of these
  // drives the whole result of the channel.
  logic [SlotW-1:0] ch_slot[NumCh];
  logic [NumCh-1:0] ch_enabled;
  logic [NumCh-1:0] ch_overrun;
  logic [NumCh-1:0] ch_record;

  always_comb begin
    for (int c = 0; c < NumCh; c++) begin
      ch_slot[c] = '0;
      ch_enabled[c] = 1'b0;
      ch_overrun[c] = 1'b0;
      ch_record[c] = 1'b0;
      for (int i = 0; i < QueueDepth; i++) begin
        if (sel_copy[ChCopy+c][i]) begin
          ch_slot[c] = ch_slot[c] | slot_q[i];
          ch_enabled[c] = ch_enabled[c] | ch_en_q[i][c];
          ch_overrun[c] = ch_overrun[c] | overrun_q[i];
          ch_record[c] = ch_record[c] | (has_event_q[i] && !late_q[i]);
        end
      end
    end
  end

  always_comb begin
    retried = 1'b0;
    for (int c = 0; c < NumCh; c++) begin
      ch_d[c] = '0;
      if (ch_record[c] && !out_event_done_q) begin
        if (!ch_enabled[c]) begin
          ch_d[c].flags[ChFlagDisabled] = 1'b1;
        end else if (ch_overrun[c]) begin
          ch_d[c].flags[ChFlagOverrun] = 1'b1;
        end else begin
          ch_d[c] = slot_ch_i[ch_slot[c]][c];
        end
      end
      retried = retried || ch_d[c].flags[ChFlagRetried];
    end
  end

  always_comb begin
    hdr_d = '0;
    hdr_d.seq = out_seq;
    if (record_event) begin
      hdr_d.rtype = RecEvent;
      hdr_d.cls = ClassInvalid;
      hdr_d.flags[EvFlagPileup] = head_pileup || head_hit;
      hdr_d.flags[EvFlagRetry] = retried;
      hdr_d.ts = head_ts;
      hdr_d.t = head_t;
      hdr_d.fired = head_fired;
    end else if (event_part) begin
      hdr_d.rtype = RecOverflow;
      hdr_d.flags = OvfLate;
      hdr_d.ts = head_ts;
      hdr_d.t = head_t;
    end else begin
      hdr_d.rtype = RecOverflow;
      hdr_d.flags = OvfRefused;
      hdr_d.ts = head_run_ts;
      hdr_d.t = head_run_t;
      hdr_d.run_index = out_run_q;
    end
  end

  // OUTPUT REGISTER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_event_q <= 1'b0;
      rec_hdr_o   <= '0;
      for (int c = 0; c < NumCh; c++) begin
        rec_ch_o[c] <= '0;
      end
    end else begin
      if (load) begin
        out_valid_q <= 1'b1;
        out_event_q <= event_part;
        rec_hdr_o   <= hdr_d;
        for (int c = 0; c < NumCh; c++) begin
          rec_ch_o[c] <= ch_d[c];
        end
      end else if (handshake) begin
        out_valid_q <= 1'b0;
      end
    end
  end

  assign rec_valid_o = out_valid_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [NumCh*$bits(lh_ch_result_t)-1:0] rec_ch_flat;

  always_comb begin
    for (int c = 0; c < NumCh; c++) begin
      rec_ch_flat[c*$bits(lh_ch_result_t)+:$bits(lh_ch_result_t)] = rec_ch_o[c];
    end
  end
`endif

  `LH_ASSERT(QueueCountRange, count_q <= CountW'(QueueDepth), clk_i, rst_ni)
  `LH_ASSERT(QueueNoAllocWhenFull, !(alloc && (count_q == CountW'(QueueDepth))), clk_i, rst_ni)
  `LH_ASSERT(QueueOpenWithin, open_count_q <= count_q, clk_i, rst_ni)
  `LH_ASSERT(QueueFreeBehindOpen,
             free_head |-> ((count_q - open_count_q) != '0) || (open_advance && (open_q == head_q)),
             clk_i, rst_ni)
  `LH_ASSERT(QueueFreeFinished, free_head |-> entry_done[head_q], clk_i, rst_ni)
  `LH_ASSERT(QueueRunOnlyHasRun, (count_q != '0) && !event_part |-> (head_run_count != '0), clk_i,
             rst_ni)
  `LH_ASSERT(QueueSlotFreeOnStart, start_o |-> slot_free, clk_i, rst_ni)
  `LH_ASSERT(QueueClearOnStart, start_o |-> slot_clear_o, clk_i, rst_ni)
  `LH_ASSERT(QueueAdmitIsValid, arr_admit_i |-> arr_valid_i, clk_i, rst_ni)
  `LH_ASSERT(QueueFreeCount, queue_free_o == ((count_q + CountW'(alloc)) < CountW'(QueueDepth)),
             clk_i, rst_ni)
  `LH_ASSERT(QueueHeadSelect, head_sel_q == (QueueDepth'(1) << head_q), clk_i, rst_ni)
  for (genvar k = 0; k < SelCopies; k++) begin : g_sel_check
    `LH_ASSERT(QueueSelCopy, sel_copy[k] == head_sel_q, clk_i, rst_ni)
  end
  `LH_ASSERT(QueueOutMatchesHead,
             out_valid_q |-> (out_event_q == event_part) && (rec_hdr_o.seq == out_seq), clk_i,
             rst_ni)
  `LH_ASSERT(QueueSeqPlus, out_seq_plus_q == out_seq_q + 1'b1, clk_i, rst_ni)
  `LH_ASSERT_HANDSHAKE(RecHandshake, rec_valid_o, rec_ready_i, {rec_hdr_o, rec_ch_flat}, clk_i,
                       rst_ni)
  `LH_ASSERT_KNOWN(RecValidKnown, rec_valid_o, clk_i, rst_ni)
  `LH_ASSERT_KNOWN(LockKnown, {lock_valid_o, lock_sidx_o}, clk_i, rst_ni)

endmodule
