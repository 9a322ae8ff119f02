// Reconstruction test: random segments coded by the testbench's own encoders
// (interface specification, "Payload codings"), a VOQ admission model, and the
// expected cells built from the layout rule and the cell rules of "Receive
// datapath rules"
`timescale 1ns / 1ps

module tb_ksc_rx_recon;

  import ksc_pkg::*;
  import tb_ksc_common_pkg::*;

  localparam int unsigned Link = 5;

  logic clk;
  logic rst_n;
  logic seg_valid;
  logic seg_ready;
  ksc_rx_payload_t seg;
  ksc_link_map_t map_old;
  ksc_link_map_t map_new;
  ksc_rx_version_t version;
  logic reserve_valid;
  logic [KSC_PORT_W-1:0] reserve_port;
  logic [8:0] reserve_cells;
  logic reserve_ok;
  logic release_valid;
  logic [KSC_PORT_W-1:0] release_port;
  logic [8:0] release_cells;
  logic enq_valid;
  logic [KSC_PORT_W-1:0] enq_port;
  ksc_cell_t enq_cell;
  logic overflow;
  logic disabled;
  logic [KSC_ROUND_W-1:0] current_round;
  logic [KSC_ROUND_W-1:0] current_index;
  logic aged;

  ksc_rx_recon #(
      .LINK(Link)
  ) dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .seg_valid_i      (seg_valid),
      .seg_ready_o      (seg_ready),
      .seg_i            (seg),
      .map_old_i        (map_old),
      .map_new_i        (map_new),
      .version_i        (version),
      .round_i          (current_round),
      .round_index_i    (current_index),
      .strobe_i         (strobe),
      .reference_clear_i(reference_clear),
      .reserve_valid_o  (reserve_valid),
      .reserve_port_o   (reserve_port),
      .reserve_cells_o  (reserve_cells),
      .reserve_ok_i     (reserve_ok),
      .release_valid_o  (release_valid),
      .release_port_o   (release_port),
      .release_cells_o  (release_cells),
      .enq_valid_o      (enq_valid),
      .enq_port_o       (enq_port),
      .enq_cell_o       (enq_cell),
      .overflow_o       (overflow),
      .disabled_o       (disabled),
      .aged_o           (aged),
      .report_valid_o   (),
      .report_seq_o     (),
      .count_pair_o     (),
      .count_reference_o()
  );

  // Round strobe when the round steps by one, a counter write when it jumps
  logic strobe;
  logic reference_clear;
  logic [KSC_ROUND_W-1:0] round_seen;

  always @(posedge clk) begin
    round_seen <= current_round;
  end

  assign strobe = rst_n && (current_round == round_seen + 1'b1);
  assign reference_clear = rst_n && (current_round != round_seen) && !strobe;

  tb_ksc_clock u_clock (
      .clk_o (clk),
      .rst_no(rst_n)
  );

  // ---------------------------------------------------------------------------
  // Layout and codings
  // ---------------------------------------------------------------------------

  function automatic int stabilizers(int code);
    return (2 * code + 1) * (2 * code + 1) - 1;
  endfunction

  function automatic int index_bits(int code);
    int n;
    int w;
    n = stabilizers(code);
    w = 0;
    while ((1 << w) < n) begin
      w++;
    end
    return w;
  endfunction

  function automatic ksc_cell_record_t index_record(int code, int index);
    int half;
    int j;
    ksc_cell_record_t record;
    half = stabilizers(code) / 2;
    record.stype = (index >= half);
    j = index % half;
    record.y = KSC_Y_W'(j / (code + 1));
    record.x = KSC_X_W'(j % (code + 1));
    return record;
  endfunction

  typedef bit stream_t[$];

  // Payload bytes of one coding, or an empty list if it is longer than RAW
  function automatic void encode(int coding, int code, int index[$], ref byte unsigned bytes[$]);
    stream_t stream;
    int n;
    int raw_bytes;
    n = stabilizers(code);
    raw_bytes = (n + 7) / 8;
    if (coding == int'(CODING_RAW)) begin
      bit bits[int];
      foreach (index[i]) bits[index[i]] = 1'b1;
      for (int b = 0; b < 8 * raw_bytes; b++) begin
        stream.push_back(bits.exists(b));
      end
    end else if (coding == int'(CODING_SPARSE)) begin
      foreach (index[i]) begin
        for (int b = 0; b < index_bits(code); b++) stream.push_back(bit'((index[i] >> b) & 1));
      end
      while (stream.size() % 8 != 0) stream.push_back(1'b0);
    end else begin
      int k;
      int previous;
      k = coding;
      previous = -1;
      foreach (index[i]) begin
        int gap;
        gap = index[i] - previous - 1;
        for (int o = 0; o < (gap >> k); o++) stream.push_back(1'b1);
        stream.push_back(1'b0);
        for (int b = 0; b < k; b++) stream.push_back(bit'((gap >> b) & 1));
        previous = index[i];
      end
      while (stream.size() % 8 != 0) stream.push_back(1'b1);
    end
    bytes.delete();
    for (int b = 0; b < stream.size() / 8; b++) begin
      byte unsigned value;
      value = 0;
      for (int i = 0; i < 8; i++) value |= byte'(stream[8*b+i]) << i;
      bytes.push_back(value);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Expected cells
  // ---------------------------------------------------------------------------

  typedef struct {
    ksc_cell_t item_cell;
    int port;
    int segment;
  } cell_t;

  longint cycle_count;
  longint segment_start[int];
  int segment_number;
  int latency_min;
  int latency_max;
  longint latency_sum;
  int latency_seen;
  int last_segment_seen;

  cell_t expected[$];
  int expect_reserve[$];
  int expect_release[$];

  function automatic ksc_cell_t tag_cell(ksc_cell_kind_e kind, bit last, int patch, int slot,
                                         int round_number, logic [63:0] data);
    ksc_cell_t made;
    made.tag.kind = kind;
    made.tag.last = last;
    made.tag.link = KSC_LINK_W'(Link);
    made.tag.patch = KSC_PATCH_W'(patch);
    made.tag.slot = KSC_SLOT_W'(slot);
    made.tag.round_slot = KSC_ROUND_SLOT_W'(round_number % 4);
    made.data = data;
    return made;
  endfunction

  // Cell expected on the entry's port for the segment being sent
  function automatic void expect_cell(ksc_cell_kind_e kind, bit last, ksc_map_entry_t entry,
                                      int patch, int round_number, logic [63:0] data);
    expected.push_back('{tag_cell(kind, last, patch, entry.slot, round_number, data), entry.port,
                       segment_number});
  endfunction

  function automatic logic [63:0] final_word(ksc_release_rec_e status, int count_value, int code,
                                             bit reset);
    ksc_final_info_t info;
    info = '0;
    info.status = status;
    info.count = KSC_COUNT_W'(count_value);
    info.distance = KSC_DIST_W'(code);
    info.reset = reset;
    return {info, 43'd0};
  endfunction

  // ---------------------------------------------------------------------------
  // VOQ admission model: refuses a set share of reservations
  // ---------------------------------------------------------------------------

  // One answer per reservation attempt, in segment order, so the answers do
  // not depend on when the design asks
  int refuse_percent;
  bit answers[$];
  bit answer_next;

  // Taken between clock edges, after this edge's attempt and new segment
  always @(negedge clk) begin
    answer_next = (answers.size() == 0) ? 1'b1 : answers[0];
  end
  int reserved_open;
  int cells_in;
  int reservations;
  int refusals;
  int overflow_count;
  int disabled_count;
  int aged_count;
  int releases;
  int refused_segments;
  int disabled_segments;
  int aged_segments;
  int aged_percent;
  // Data segments of 5 to 8 defects on record patches only, so that most close with two cells
  bit two_cell;
  bit renumber;
  // The new map version applies from the strobe of round index 600. We
  // count strobes from the run's first round, so a run that starts past
  // index 600 reaches the switch only after the index wraps.
  int first_round;
  int switch_after;

  always_comb begin
    reserve_ok = 1'b0;
    if (reserve_valid) begin
      reserve_ok = answer_next;
    end
  end

  always @(posedge clk) begin
    cycle_count++;
    if (rst_n) begin
      if (reserve_valid) begin
        if (reserve_ok) begin
          reservations++;
          reserved_open += int'(reserve_cells);
          if (expect_reserve.size() == 0) begin
            tb_error($sformatf("reservation of %0d cells not expected", reserve_cells));
          end else begin
            int want;
            want = expect_reserve.pop_front();
            if (want != int'(reserve_cells)) begin
              tb_error($sformatf("reserved %0d cells, expected %0d", reserve_cells, want));
            end
          end
        end else begin
          refusals++;
        end
        if (answers.size() == 0) begin
          tb_error("reservation attempt not expected");
        end else begin
          void'(answers.pop_front());
        end
      end
      if (enq_valid) begin
        cell_t want;
        cells_in++;
        reserved_open--;
        if (reserved_open < 0) begin
          tb_error("item_cell written beyond its reservation");
        end
        if (expected.size() == 0) begin
          tb_error($sformatf("unexpected item_cell %h", enq_cell));
        end else begin
          want = expected.pop_front();
          if (want.segment != last_segment_seen) begin
            int latency;
            last_segment_seen = want.segment;
            latency = int'(cycle_count - segment_start[want.segment]);
            latency_sum += latency;
            latency_seen++;
            if (latency < latency_min) latency_min = latency;
            if (latency > latency_max) latency_max = latency;
          end
          if (want.item_cell != enq_cell || want.port != int'(enq_port)) begin
            tb_error($sformatf(
                     "item_cell %h port %0d, expected %h port %0d",
                     enq_cell,
                     enq_port,
                     want.item_cell,
                     want.port
                     ));
          end
        end
      end
      if (release_valid) begin
        releases++;
        reserved_open -= int'(release_cells);
        if (expect_release.size() == 0) begin
          tb_error("unexpected release");
        end else begin
          int want;
          want = expect_release.pop_front();
          if (want != int'(release_cells)) begin
            tb_error($sformatf("released %0d cells, expected %0d", release_cells, want));
          end
        end
      end
      overflow_count += int'(overflow);
      disabled_count += int'(disabled);
      aged_count += int'(aged);
    end
  end

  // Cell queue in front of the enqueue port, watched from outside
  int two_cell_closes;
  int queue_peak;

  always @(posedge clk) begin
    if (rst_n) begin
      two_cell_closes += int'(dut.u_pack.writes == 2'd2);
      if (int'(dut.u_pack.queue_count_q) > queue_peak) queue_peak = int'(dut.u_pack.queue_count_q);
    end
  end

  // ---------------------------------------------------------------------------
  // Segments
  // ---------------------------------------------------------------------------

  int coding_seen[8];
  int defects_total;
  int status_segments;
  int data_cycles;
  int segment_cycles;
  int first_cell_latency_max;

  task automatic send_segment(ksc_rx_seg_desc_t desc, byte unsigned bytes[$], int now,
                              int now_number);
    int words;
    words = (bytes.size() + 7) / 8;
    if (words == 0) words = 1;
    segment_start[segment_number] = cycle_count + 1;
    for (int w = 0; w < words; w++) begin
      ksc_rx_payload_t item;
      item.desc  = desc;
      item.first = (w == 0);
      item.last  = (w == words - 1);
      item.bytes = 4'(((bytes.size() - 8 * w) > 8) ? 8 : bytes.size() - 8 * w);
      item.data  = '0;
      for (int b = 0; b < 8; b++) begin
        if (8 * w + b < bytes.size()) item.data[8*b+:8] = bytes[8*w+b];
      end
      seg_valid <= 1'b1;
      seg <= item;
      if (w == 0) begin
        current_index <= KSC_ROUND_W'(now);
        current_round <= KSC_ROUND_W'(now_number);
        if ((now - first_round + 65536) % 65536 >= switch_after) version.switch_reached <= 1'b1;
      end
      @(posedge clk);
      while (!seg_ready) @(posedge clk);
    end
  endtask

  // One segment with its expected reservation and cells. The round's index
  // gives its age, slot and map version. With renumber set, as after ROUND
  // writes, the number is unrelated to the index.
  task automatic run_segment(int patch, int round_number);
    ksc_rx_seg_desc_t desc;
    ksc_map_entry_t entry;
    bit use_new;
    int code;
    int n;
    int coding;
    int index[$];
    byte unsigned bytes[$];
    int cells;
    int written;
    bit data;
    bit refused;
    bit final_refused;
    bit held;
    int age;
    int number;
    int now_number;

    number = round_number;
    if (renumber) number = $urandom_range(65535, 0);
    use_new = (round_number - first_round + 65536) % 65536 >= switch_after;
    entry = use_new ? map_new[patch] : map_old[patch];
    code = $urandom_range(12, 1);
    n = stabilizers(code);
    desc = '0;
    desc.patch = KSC_PATCH_W'(patch);
    desc.distance = KSC_DIST_W'(code);
    desc.round = 16'(number);
    desc.round_index = 16'(round_number);
    data = two_cell || ($urandom_range(99, 0) < 80);

    if (data) begin
      int density;
      bit taken[int];
      int defects;
      desc.kind = SEG_DATA;
      desc.reset = $urandom_range(9, 0) == 0;
      desc.status = desc.reset ? REC_DATA_RESET : REC_DATA;
      density = $urandom_range(3, 0);
      defects = (density == 0) ? 0 : $urandom_range(n * density / 12, 0);
      if (two_cell) defects = $urandom_range((n < 8) ? n : 8, 5);
      while (index.size() < defects) begin
        int i;
        i = $urandom_range(n - 1, 0);
        if (!taken.exists(i)) begin
          taken[i] = 1'b1;
          index.push_back(i);
        end
      end
      index.sort();
      // Any coding that fits, RAW otherwise
      coding = $urandom_range(6, 0);
      encode(coding, code, index, bytes);
      if (bytes.size() > (n + 7) / 8) begin
        coding = int'(CODING_RAW);
        encode(coding, code, index, bytes);
      end
      desc.coding = 3'(coding);
      desc.length = KSC_LEN_W'(bytes.size());
      desc.raw_count = KSC_COUNT_W'(index.size());
      coding_seen[coding]++;
      defects_total += index.size();
    end else begin
      ksc_release_rec_e causes[5] = '{
          REC_CORRUPTED,
          REC_DROPPED,
          REC_READOUT,
          REC_INCOMPLETE,
          REC_HISTORY
      };
      desc.kind   = SEG_ERASURE;
      desc.status = causes[$urandom_range(4, 0)];
      desc.length = '0;
      status_segments++;
    end

    // Reservation
    if (!data) begin
      cells = 1;
    end else if (entry.bitmap) begin
      cells = (n + 63) / 64 + 1;
    end else begin
      int bound;
      if (coding == int'(CODING_RAW)) bound = index.size();
      else if (coding == int'(CODING_SPARSE)) bound = 8 * bytes.size() / index_bits(code);
      else bound = 8 * bytes.size() / (coding + 1);
      cells = (bound + 3) / 4;
      if (cells == 0) cells = 1;
    end

    // Current round at the head. A held segment is 3 or more rounds old, and
    // some are far older, so the age wraps past half the round range.
    held = 1'b0;
    age  = 0;
    if (aged_percent > 0) begin
      held = $urandom_range(99, 0) < aged_percent;
      if (!held) age = $urandom_range(2, 0);
      else if ($urandom_range(3, 0) == 0) age = $urandom_range(65535, 3);
      else age = $urandom_range(6, 3);
    end

    refused = 1'b0;
    final_refused = 1'b0;
    if (held) begin
      // Dropped at the head, with no reservation and no cell
    end else if (entry.enable && $urandom_range(99, 0) < refuse_percent) begin
      refused = 1'b1;
      final_refused = $urandom_range(1, 0);
    end
    if (entry.enable && !held) begin
      answers.push_back(!refused);
      if (refused) answers.push_back(!final_refused);
    end

    refused_segments += int'(refused);
    disabled_segments += int'(!entry.enable && !held);
    aged_segments += int'(held);
    written = 0;
    if (held) begin
      // Discarded and counted as aged
    end else if (!entry.enable) begin
      // Discarded and counted
    end else if (refused) begin
      if (!final_refused) begin
        expect_reserve.push_back(1);
        expect_cell(CELL_FINAL, 1'b1, entry, patch, round_number, final_word(
                    REC_OVERFLOW, 0, code, 1'b0));
      end
    end else if (!data) begin
      expect_reserve.push_back(1);
      expect_cell(CELL_FINAL, 1'b1, entry, patch, round_number, final_word(
                  desc.status, 0, code, 1'b0));
      written = 1;
    end else if (entry.bitmap) begin
      expect_reserve.push_back(cells);
      for (int b = 0; b < (n + 63) / 64; b++) begin
        logic [63:0] word;
        word = '0;
        foreach (index[i]) if (index[i] / 64 == b) word[index[i]%64] = 1'b1;
        expect_cell(CELL_BITMAP, 1'b0, entry, patch, round_number, word);
      end
      expect_cell(CELL_FINAL, 1'b1, entry, patch, round_number, final_word(
                  desc.status, index.size(), code, desc.reset));
      written = (n + 63) / 64 + 1;
    end else begin
      expect_reserve.push_back(cells);
      if (index.size() == 0) begin
        expect_cell(CELL_FINAL, 1'b1, entry, patch, round_number, final_word(
                    desc.status, 0, code, desc.reset));
        written = 1;
      end else begin
        int used;
        used = (index.size() + 3) / 4;
        for (int c = 0; c < used; c++) begin
          ksc_defect_cell_t body;
          int records;
          bit last;
          last = (c == used - 1);
          records = last ? index.size() - 4 * c : 4;
          body = '0;
          body.records = 3'(records);
          for (int r = 0; r < records; r++) body.record[r] = index_record(code, index[4*c+r]);
          if (last) begin
            body.final_info = final_word(desc.status, index.size(), code, desc.reset) >> 43;
          end
          expect_cell(CELL_DEFECT, last, entry, patch, round_number, body);
        end
        written = used;
      end
    end
    if (entry.enable && !held && !refused && cells > written) begin
      expect_release.push_back(cells - written);
    end

    now_number = (number + age) % 65536;
    if (renumber) now_number = (number + $urandom_range(65535, 0)) % 65536;
    send_segment(desc, bytes, (round_number + age) % 65536, now_number);
    segment_number++;
  endtask

  // ---------------------------------------------------------------------------
  // Run
  // ---------------------------------------------------------------------------

  initial begin
    int segments;
    int round_base;
    if (!$value$plusargs("segments=%d", segments)) segments = 3000;
    if (!$value$plusargs("refuse=%d", refuse_percent)) refuse_percent = 5;
    if (!$value$plusargs("aged=%d", aged_percent)) aged_percent = 0;
    if (!$value$plusargs("round_base=%d", round_base)) round_base = 0;
    two_cell = $test$plusargs("two_cell");
    renumber = $test$plusargs("renumber");
    tb_seed_process(0);

    cycle_count = 0;
    segment_number = 0;
    last_segment_seen = -1;
    latency_min = 1000000;
    latency_max = 0;
    latency_sum = 0;
    latency_seen = 0;
    answer_next = 1'b1;
    reserved_open = 0;
    seg_valid = 1'b0;
    seg = '0;
    current_round = '0;
    current_index = '0;
    for (int p = 0; p < KSC_MAX_PATCHES; p++) begin
      map_old[p].enable = (p != 13);
      map_old[p].bitmap = (p % 4 == 1);
      map_old[p].slot = KSC_SLOT_W'(15 - p);
      map_old[p].port = KSC_PORT_W'(p % 8);
      map_new[p] = map_old[p];
      map_new[p].bitmap = (p % 4 == 2);
      map_new[p].enable = (p != 14);
      map_new[p].port = KSC_PORT_W'((p + 3) % 8);
    end
    version = '0;
    version.old_valid = 1'b1;
    version.new_valid = 1'b1;
    version.switch_round = 16'd600;
    version.switch_index = 16'd600;
    first_round = round_base % 65536;
    switch_after = (600 - first_round + 65536) % 65536;

    u_clock.release_reset(4);
    @(posedge clk);

    for (int s = 0; s < segments; s++) begin
      int patch;
      patch = $urandom_range(15, 0);
      // Patches enabled in record mode in both map versions
      if (two_cell) patch = 4 * $urandom_range(3, 0) + 3 * $urandom_range(1, 0);
      run_segment(patch, (round_base + s / 4) % 65536);
    end
    // The next segment follows in the same cycle, so valid drops only here
    seg_valid <= 1'b0;
    repeat (40) @(posedge clk);

    tb_check(expected.size() == 0, $sformatf("%0d expected cells never came", expected.size()));
    tb_check(expect_reserve.size() == 0, "expected reservations never came");
    tb_check(expect_release.size() == 0, "expected releases never came");
    tb_check(answers.size() == 0, $sformatf("%0d reservation attempts never came", answers.size()));
    tb_check(reserved_open == 0, $sformatf("%0d reserved cells left open", reserved_open));
    tb_check(overflow_count == refused_segments, $sformatf(
             "%0d overflow pulses for %0d refused segments", overflow_count, refused_segments));
    tb_check(disabled_count == disabled_segments, $sformatf(
             "%0d disabled pulses for %0d disabled segments", disabled_count, disabled_segments));
    tb_check(aged_count == aged_segments, $sformatf(
             "%0d aged pulses for %0d aged segments", aged_count, aged_segments));

    $display("segments %0d (status %0d), defects %0d, cells %0d", segments, status_segments,
             defects_total, cells_in);
    $display("codings RAW %0d SPARSE %0d RICE2..6 %0d %0d %0d %0d %0d", coding_seen[0],
             coding_seen[1], coding_seen[2], coding_seen[3], coding_seen[4], coding_seen[5],
             coding_seen[6]);
    $display(
        "reservations %0d, refused %0d, overflow pulses %0d, disabled %0d, aged %0d, releases %0d",
        reservations, refusals, overflow_count, disabled_count, aged_count, releases);
    $display("first word to first cell: min %0d, mean %0.1f, max %0d cycles", latency_min,
             real'(latency_sum) / real'(latency_seen), latency_max);
    $display("run %0d cycles for %0d defects and %0d segments", cycle_count, defects_total,
             segments);
    $display("two-cell closes %0d, cell queue peak %0d of 4", two_cell_closes, queue_peak);
    tb_finish();
  end

  // Cycle watchdog
  initial begin
    repeat (25_000_000) @(posedge clk);
    tb_error("time-out");
    tb_finish();
  end

endmodule
