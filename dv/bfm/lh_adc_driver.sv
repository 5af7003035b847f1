module lh_adc_driver
  import lh_pkg::*;
(
    input  logic               clk_i,
    input  logic [       63:0] cycle_i,
    output logic               adc_valid_o,
    output logic [    ChW-1:0] adc_channel_o,
    output logic [SampleW-1:0] adc_sample_o,
    output logic               adc_sat_o,
    output logic               done_o
);

  localparam int BadChannel = 13;

  typedef enum int {
    FaultDrop = 0,
    FaultDup = 1,
    FaultBadChannel = 2
  } fault_e;

  // SCHEDULE FROM THE CASE
  string case_dir;
  longint periods;
  int offsets[NumCh];
  longint segment_base[$];
  longint segment_cut[$];  // -1 for the last segment
  int fault_period[$];
  int fault_channel[$];
  int fault_kind[$];
  int fault_offset[$];

  // CURRENT PERIOD
  logic slot_valid[PeriodCycles];
  logic [ChW-1:0] slot_channel[PeriodCycles];
  logic [SampleW-1:0] slot_sample[PeriodCycles];
  logic slot_sat[PeriodCycles];

  int hex_fd;
  logic running;
  longint base;
  longint period;

  function automatic void open_case();
    int fd;
    int count;
    int segments;
    longint first;
    longint cut;
    int line;
    int channel;
    int kind;
    int offset;

    if (!$value$plusargs("case=%s", case_dir)) $fatal(1, "TB_ERROR no +case given");

    fd = $fopen({case_dir, "/tb_adc.txt"}, "r");
    if (fd == 0) $fatal(1, "TB_ERROR cannot open %s/tb_adc.txt", case_dir);
    count = $fscanf(fd, "%d %d", periods, segments);
    for (int c = 0; c < NumCh; c++) count += $fscanf(fd, "%d", offsets[c]);
    for (int i = 0; i < segments; i++) begin
      count += $fscanf(fd, "%d %d", first, cut);
      segment_base.push_back(first);
      segment_cut.push_back(cut);
    end
    if (count != NumCh + 2 + 2 * segments) $fatal(1, "TB_ERROR malformed tb_adc.txt");
    while ($fscanf(
        fd, "%d %d %d %d", line, channel, kind, offset
    ) == 4) begin
      fault_period.push_back(line);
      fault_channel.push_back(channel);
      fault_kind.push_back(kind);
      fault_offset.push_back(offset);
    end
    $fclose(fd);

    hex_fd = $fopen({case_dir, "/adc.hex"}, "r");
    if (hex_fd == 0) $fatal(1, "TB_ERROR cannot open %s/adc.hex", case_dir);
  endfunction

  function automatic void load_period(longint index);
    int count;
    int word;
    logic [SampleW-1:0] samples[NumCh];
    logic [NumCh-1:0] sat_mask;

    foreach (slot_valid[i]) slot_valid[i] = 1'b0;
    if (index >= periods) return;

    count = 0;
    for (int c = 0; c < NumCh; c++) begin
      count += $fscanf(hex_fd, "%h", word);
      samples[c] = word[SampleW-1:0];
    end
    count += $fscanf(hex_fd, "%h", word);
    sat_mask = word[NumCh-1:0];
    if (count != NumCh + 1) $fatal(1, "TB_ERROR adc.hex ends early at period %0d", index);

    for (int c = 0; c < NumCh; c++) begin
      slot_valid[offsets[c]] = 1'b1;
      slot_channel[offsets[c]] = ChW'(c);
      slot_sample[offsets[c]] = samples[c];
      slot_sat[offsets[c]] = sat_mask[c];
    end

    // bus faults
    foreach (fault_period[i]) begin
      if (longint'(fault_period[i]) == index) begin
        int c;
        int o;
        c = fault_channel[i];
        o = fault_offset[i];
        case (fault_kind[i])
          FaultDrop: slot_valid[offsets[c]] = 1'b0;
          FaultDup, FaultBadChannel: begin
            slot_valid[o] = 1'b1;
            slot_channel[o] = (fault_kind[i] == FaultDup) ? ChW'(c) : ChW'(BadChannel);
            slot_sample[o] = samples[c];
            slot_sat[o] = sat_mask[c];
          end
          default:   $fatal(1, "TB_ERROR unknown bus fault kind %0d", fault_kind[i]);
        endcase
      end
    end
  endfunction

  // BEAT LOOP
  initial begin
    longint next;
    longint offset;

    adc_valid_o = 1'b0;
    adc_channel_o = '0;
    adc_sample_o = '0;
    adc_sat_o = 1'b0;
    done_o = 1'b0;
    running = 1'b0;
    period = -1;
    open_case();

    forever begin
      // drive at falling edges, where cycle_i already names the coming rising edge
      @(negedge clk_i);
      next = longint'(cycle_i);

      // a segment ends where rst_ni falls, the next one replays the file from period 0
      while (segment_base.size() > 0 && segment_cut[0] >= 0 && next >= segment_cut[0]) begin
        void'(segment_base.pop_front());
        void'(segment_cut.pop_front());
        running = 1'b0;
      end
      if (!running && segment_base.size() > 0 && next >= segment_base[0]) begin
        base = segment_base[0];
        running = 1'b1;
        period = -1;
        $rewind(hex_fd);
      end

      adc_valid_o = 1'b0;
      if (running && next >= base) begin
        offset = (next - base) % PeriodCycles;
        if ((next - base) / PeriodCycles != period) begin
          period = (next - base) / PeriodCycles;
          load_period(period);
        end
        if (slot_valid[offset]) begin
          adc_valid_o = 1'b1;
          adc_channel_o = slot_channel[offset];
          adc_sample_o = slot_sample[offset];
          adc_sat_o = slot_sat[offset];
        end
      end

      done_o = (segment_base.size() == 0) || (segment_base.size() == 1 && running && period >= periods);
    end
  end

endmodule
