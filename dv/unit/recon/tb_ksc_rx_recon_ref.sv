// Reconstruction test of pair coding: the testbench's own PAIR encoder and
// reference store model (interface specification, "Pair coding" and "Receive
// datapath rules"), directed cases, then random rounds with repeats,
// retransmissions, refusals, disabled entries and round counter writes
`timescale 1ns / 1ps

module tb_ksc_rx_recon_ref;

  import ksc_pkg::*;
  import tb_ksc_common_pkg::*;

  localparam int unsigned Link = 2;
  // Quiet cycles before a round change
  localparam int SettleCycles = 4;

  logic clk;
  logic rst_n;
  logic seg_valid;
  logic seg_ready;
  ksc_rx_payload_t seg;
  ksc_link_map_t map;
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
  logic aged;
  logic report_valid;
  logic [KSC_SEQ_W-1:0] report_seq;
  logic count_pair;
  logic count_reference;
  logic [KSC_ROUND_W-1:0] current_round;
  logic strobe;
  logic reference_clear;
  logic [KSC_ROUND_W-1:0] round_seen;
  logic clear_force;
  int distance_codes[3] = '{1, 2, 12};

  ksc_rx_recon #(
      .LINK(Link)
  ) dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .seg_valid_i      (seg_valid),
      .seg_ready_o      (seg_ready),
      .seg_i            (seg),
      .map_old_i        (map),
      .map_new_i        (map),
      .version_i        (version),
      .round_i          (current_round),
      .round_index_i    (current_round),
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
      .report_valid_o   (report_valid),
      .report_seq_o     (report_seq),
      .count_pair_o     (count_pair),
      .count_reference_o(count_reference)
  );

  tb_ksc_clock u_clock (
      .clk_o (clk),
      .rst_no(rst_n)
  );

  // Round strobe when the round steps by one, a counter write when it jumps
  always @(posedge clk) begin
    round_seen <= current_round;
  end

  assign strobe = rst_n && (current_round == round_seen + 1'b1);
  assign reference_clear = rst_n && (((current_round != round_seen) && !strobe) || clear_force);

  // ---------------------------------------------------------------------------
  // Layout and codings
  // ---------------------------------------------------------------------------

  typedef int index_list_t[$];
  typedef bit stream_t[$];

  function automatic int stabilizers(int code);
    return (2 * code + 1) * (2 * code + 1) - 1;
  endfunction

  function automatic int index_bits(int code);
    int w;
    w = 0;
    while ((1 << w) < stabilizers(code)) w++;
    return w;
  endfunction

  function automatic int raw_bytes(int code);
    return (stabilizers(code) + 7) / 8;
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

  function automatic bit contains(index_list_t list, int value);
    foreach (list[i]) if (list[i] == value) return 1'b1;
    return 1'b0;
  endfunction

  // Fields of SPARSE or codes of RICE k, without padding
  function automatic stream_t code_stream(int coding, int code, index_list_t index);
    stream_t stream;
    if (coding == int'(CODING_SPARSE)) begin
      foreach (index[i]) begin
        for (int b = 0; b < index_bits(code); b++) stream.push_back(bit'((index[i] >> b) & 1));
      end
    end else begin
      int previous;
      previous = -1;
      foreach (index[i]) begin
        int gap;
        gap = index[i] - previous - 1;
        for (int o = 0; o < (gap >> coding); o++) stream.push_back(1'b1);
        stream.push_back(1'b0);
        for (int b = 0; b < coding; b++) stream.push_back(bit'((gap >> b) & 1));
        previous = index[i];
      end
    end
    return stream;
  endfunction

  function automatic void to_bytes(stream_t stream, bit pad, ref byte unsigned bytes[$]);
    while (stream.size() % 8 != 0) stream.push_back(pad);
    bytes.delete();
    for (int b = 0; b < stream.size() / 8; b++) begin
      byte unsigned value;
      value = 0;
      for (int i = 0; i < 8; i++) value |= byte'(stream[8*b+i]) << i;
      bytes.push_back(value);
    end
  endfunction

  // Independent payload; RAW when the coding is longer than RAW
  function automatic int encode(int coding, int code, index_list_t index,
                                ref byte unsigned bytes[$]);
    stream_t stream;
    if (coding != int'(CODING_RAW)) begin
      stream = code_stream(coding, code, index);
      to_bytes(stream, coding != int'(CODING_SPARSE), bytes);
      if (bytes.size() <= raw_bytes(code)) return coding;
    end
    stream.delete();
    for (int b = 0; b < 8 * raw_bytes(code); b++) stream.push_back(contains(index, b));
    to_bytes(stream, 1'b0, bytes);
    return int'(CODING_RAW);
  endfunction

  // PAIR payload of round r against D(r - 1). An inner coding below zero
  // takes the shortest one, ties to the lowest code.
  function automatic int encode_pair(int code, index_list_t previous, index_list_t now, int inner,
                                     ref byte unsigned bytes[$]);
    stream_t stream;
    stream_t body;
    index_list_t fresh;
    foreach (now[i]) if (!contains(previous, now[i])) fresh.push_back(now[i]);
    if (fresh.size() == 0) begin
      inner = 0;
    end else if (inner <= 0) begin
      int best;
      best = -1;
      for (int c = 1; c <= 6; c++) begin
        stream_t trial;
        trial = code_stream(c, code, fresh);
        if (best < 0 || trial.size() < best) begin
          best  = trial.size();
          inner = c;
        end
      end
    end
    for (int b = 0; b < 3; b++) stream.push_back(bit'((inner >> b) & 1));
    foreach (previous[j]) stream.push_back(contains(now, previous[j]));
    if (inner != 0) body = code_stream(inner, code, fresh);
    foreach (body[i]) stream.push_back(body[i]);
    to_bytes(stream, inner >= 2, bytes);
    return inner;
  endfunction

  // ---------------------------------------------------------------------------
  // Reference store model
  // ---------------------------------------------------------------------------

  bit ref_valid[4][16];
  int ref_round[4][16];
  int ref_code[4][16];
  index_list_t ref_events[4][16];

  function automatic void ref_write(int patch, int round_number, int code, index_list_t events);
    int slot;
    slot = round_number % 4;
    ref_valid[slot][patch] = 1'b1;
    ref_round[slot][patch] = round_number;
    ref_code[slot][patch] = code;
    ref_events[slot][patch] = events;
  endfunction

  function automatic void ref_clear_all();
    foreach (ref_valid[s, p]) ref_valid[s][p] = 1'b0;
  endfunction

  // ---------------------------------------------------------------------------
  // Expected cells, reservations, releases and pulses
  // ---------------------------------------------------------------------------

  typedef struct {
    ksc_cell_t item_cell;
    int port;
  } cell_t;

  cell_t expected[$];
  int expect_reserve[$];
  int expect_release[$];
  int expect_report[$];
  bit answers[$];
  bit answer_next;
  int reserved_open;
  int expect_pairs;
  int expect_references;
  int expect_disabled;
  int expect_aged;
  int expect_overflow;
  int pairs_seen;
  int references_seen;
  int disabled_seen;
  int aged_seen;
  int overflow_seen;
  int cells_seen;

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

  function automatic void expect_cell(ksc_cell_kind_e kind, bit last, int patch, int round_number,
                                      logic [63:0] data);
    expected.push_back('{tag_cell(kind, last, patch, map[patch].slot, round_number, data),
                       map[patch].port});
  endfunction

  // Cells of a delivered patch round, after a reservation of the given size
  function automatic void expect_data(int patch, int round_number, int code, index_list_t events,
                                      ksc_release_rec_e status, bit reset, int cells);
    int written;
    int n;
    n = stabilizers(code);
    expect_reserve.push_back(cells);
    if (map[patch].bitmap) begin
      for (int b = 0; b < (n + 63) / 64; b++) begin
        logic [63:0] word;
        word = '0;
        foreach (events[i]) if (events[i] / 64 == b) word[events[i]%64] = 1'b1;
        expect_cell(CELL_BITMAP, 1'b0, patch, round_number, word);
      end
      expect_cell(CELL_FINAL, 1'b1, patch, round_number, final_word(
                  status, events.size(), code, reset));
      written = (n + 63) / 64 + 1;
    end else if (events.size() == 0) begin
      expect_cell(CELL_FINAL, 1'b1, patch, round_number, final_word(status, 0, code, reset));
      written = 1;
    end else begin
      int used;
      used = (events.size() + 3) / 4;
      for (int c = 0; c < used; c++) begin
        ksc_defect_cell_t body;
        int records;
        bit last;
        last = (c == used - 1);
        records = last ? events.size() - 4 * c : 4;
        body = '0;
        body.records = 3'(records);
        for (int r = 0; r < records; r++) body.record[r] = index_record(code, events[4*c+r]);
        if (last) body.final_info = final_word(status, events.size(), code, reset) >> 43;
        expect_cell(CELL_DEFECT, last, patch, round_number, body);
      end
      written = used;
    end
    tb_check(cells >= written, $sformatf(
             "model: %0d cells written under a reservation of %0d", written, cells));
    if (cells > written) expect_release.push_back(cells - written);
  endfunction

  // Independent sizing of a record-mode reservation
  function automatic int cells_for(int coding, int code, int length, int count_value, int m,
                                   int inner);
    int bound;
    int n;
    n = stabilizers(code);
    if (coding == int'(CODING_RAW)) begin
      bound = count_value;
    end else if (coding == int'(CODING_PAIR)) begin
      int shortest;
      bound = m;
      if (inner == 1) shortest = index_bits(code);
      else shortest = inner + 1;
      if (inner >= 1 && inner <= 6) bound += (8 * length - 3 - m) / shortest;
      if (bound > n) bound = n;
    end else if (coding == int'(CODING_SPARSE)) begin
      bound = 8 * length / index_bits(code);
    end else begin
      bound = 8 * length / (coding + 1);
    end
    return (bound == 0) ? 1 : (bound + 3) / 4;
  endfunction

  // VOQ answers are taken between clock edges, one per attempt in order
  always @(negedge clk) begin
    answer_next = (answers.size() == 0) ? 1'b1 : answers[0];
  end

  always_comb begin
    reserve_ok = reserve_valid && answer_next;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (reserve_valid) begin
        if (answers.size() == 0) tb_error("reservation attempt not expected");
        else void'(answers.pop_front());
        if (reserve_ok) begin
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
        end
      end
      if (enq_valid) begin
        cells_seen++;
        reserved_open--;
        if (reserved_open < 0) tb_error("cell written beyond its reservation");
        if (expected.size() == 0) begin
          tb_error($sformatf("unexpected cell %h", enq_cell));
        end else begin
          cell_t want;
          want = expected.pop_front();
          if (want.item_cell != enq_cell || want.port != int'(enq_port)) begin
            tb_error($sformatf(
                     "cell %h port %0d, expected %h port %0d",
                     enq_cell,
                     enq_port,
                     want.item_cell,
                     want.port
                     ));
          end
        end
      end
      if (release_valid) begin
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
      if (report_valid) begin
        if (expect_report.size() == 0) begin
          tb_error($sformatf("report of sequence %0d not expected", report_seq));
        end else begin
          int want;
          want = expect_report.pop_front();
          if (want != int'(report_seq)) begin
            tb_error($sformatf("report of sequence %0d, expected %0d", report_seq, want));
          end
        end
      end
      pairs_seen += int'(count_pair);
      references_seen += int'(count_reference);
      disabled_seen += int'(disabled);
      aged_seen += int'(aged);
      overflow_seen += int'(overflow);
    end
  end

  // ---------------------------------------------------------------------------
  // Segments
  // ---------------------------------------------------------------------------

  int seq_next;
  int pair_decoded;
  int pair_erased;
  int older_slot_decodes;

  task automatic send_words(ksc_rx_seg_desc_t desc, byte unsigned bytes[$]);
    int words;
    words = (bytes.size() + 7) / 8;
    if (words == 0) words = 1;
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
      @(posedge clk);
      while (!seg_ready) @(posedge clk);
    end
  endtask

  // The next segment follows in the same time step, so the valid drops only
  // where the testbench waits (settle and the end of a burst). Dropping it at
  // the end of every segment put two non-blocking assignments to it into one
  // time step, and Verilator's timing build kept the drop over the next
  // segment's raise: that segment was never offered, and the run waited for
  // its ready for ever.
  task automatic idle_words();
    seg_valid <= 1'b0;
  endtask

  // One DATA segment as the transmitter built it: the events of the round,
  // the coding field and payload bytes, and its sequence number. The model
  // predicts what reconstruction does with it in the current round.
  task automatic send_data(int patch, int round_number, int code, index_list_t events, int coding,
                           byte unsigned bytes[$], index_list_t encoded_against, int seq,
                           int refuse);
    ksc_rx_seg_desc_t desc;
    int age;
    bit enabled;
    bit decoded;
    index_list_t result;

    desc = '0;
    desc.kind = SEG_DATA;
    desc.coding = 3'(coding);
    desc.patch = KSC_PATCH_W'(patch);
    desc.distance = KSC_DIST_W'(code);
    desc.round = 16'(round_number);
    desc.round_index = 16'(round_number);
    desc.length = KSC_LEN_W'(bytes.size());
    desc.raw_count = KSC_COUNT_W'(events.size());
    desc.status = REC_DATA;
    desc.seq = KSC_SEQ_W'(seq);

    age = int'(current_round) - round_number;
    if (age < 0) age += 65536;
    enabled = map[patch].enable;
    decoded = 1'b1;
    result  = events;

    if (age >= 3) begin
      expect_aged++;
      decoded = 1'b0;
    end else if (coding == int'(CODING_PAIR)) begin
      int slot;
      int m;
      slot = (round_number + 65535) % 4;
      m = ref_valid[slot][patch] ? ref_events[slot][patch].size() : 0;
      if (!ref_valid[slot][patch] || ref_round[slot][patch] != (round_number + 65535) % 65536 ||
          ref_code[slot][patch] != code || 3 + m > 8 * bytes.size()) begin
        // REFERENCE erasure and a report request
        decoded = 1'b0;
        pair_erased++;
        expect_report.push_back(seq);
        if (enabled) begin
          expect_references++;
          answers.push_back(refuse == 0);
          if (refuse != 0) answers.push_back(refuse == 1);
          if (refuse == 0) begin
            expect_reserve.push_back(1);
            expect_cell(CELL_FINAL, 1'b1, patch, round_number, final_word(
                        REC_REFERENCE, 0, code, 1'b0));
          end else begin
            expect_overflow++;
            if (refuse == 1) begin
              expect_reserve.push_back(1);
              expect_cell(CELL_FINAL, 1'b1, patch, round_number, final_word(
                          REC_OVERFLOW, 0, code, 1'b0));
            end
          end
        end else begin
          expect_disabled++;
        end
      end else begin
        // Masked elements of D(r - 1) together with the new events
        index_list_t previous;
        int inner;
        byte unsigned first;
        previous = ref_events[slot][patch];
        first = bytes[0];
        inner = first & 7;
        tb_check(previous == encoded_against, $sformatf(
                 "testbench: patch %0d round %0d coded against %p, the model holds %p",
                 patch,
                 round_number,
                 encoded_against,
                 previous
                 ));
        expect_pairs++;
        pair_decoded++;
        if (age >= 2) older_slot_decodes++;
        if (enabled) begin
          int cells;
          cells = map[patch].bitmap ? (stabilizers(code) + 63) / 64 + 1 :
              cells_for(coding, code, bytes.size(), events.size(), previous.size(), inner);
          answers.push_back(refuse == 0);
          if (refuse != 0) answers.push_back(refuse == 1);
          if (refuse == 0) begin
            expect_data(patch, round_number, code, result, REC_DATA, 1'b0, cells);
          end else begin
            expect_overflow++;
            if (refuse == 1) begin
              expect_reserve.push_back(1);
              expect_cell(CELL_FINAL, 1'b1, patch, round_number, final_word(
                          REC_OVERFLOW, 0, code, 1'b0));
            end
          end
        end else begin
          expect_disabled++;
        end
      end
    end else if (enabled) begin
      answers.push_back(refuse == 0);
      if (refuse != 0) answers.push_back(refuse == 1);
      if (refuse == 0) begin
        int cells;
        cells = map[patch].bitmap ? (stabilizers(code) + 63) / 64 + 1 :
            cells_for(coding, code, bytes.size(), events.size(), 0, 0);
        expect_data(patch, round_number, code, events, REC_DATA, 1'b0, cells);
      end else begin
        expect_overflow++;
        if (refuse == 1) begin
          expect_reserve.push_back(1);
          expect_cell(CELL_FINAL, 1'b1, patch, round_number, final_word(REC_OVERFLOW, 0, code, 1'b0
                      ));
        end
      end
    end else begin
      expect_disabled++;
    end

    if (decoded) ref_write(patch, round_number, code, result);
    send_words(desc, bytes);
  endtask

  // Events of a round from the previous one: repeats, fresh ones and a density
  function automatic index_list_t next_events(int code, index_list_t previous, int repeat_percent,
                                              int fresh_permille);
    index_list_t events;
    int n;
    n = stabilizers(code);
    for (int i = 0; i < n; i++) begin
      if (contains(previous, i)) begin
        if ($urandom_range(99, 0) < repeat_percent) events.push_back(i);
      end else if ($urandom_range(999, 0) < fresh_permille) begin
        events.push_back(i);
      end
    end
    return events;
  endfunction

  // Round r of a patch, coded as PAIR against the given previous round
  task automatic send_pair(int patch, int round_number, int code, index_list_t previous,
                           index_list_t events, int inner, int refuse);
    byte unsigned bytes[$];
    void'(encode_pair(code, previous, events, inner, bytes));
    if (bytes.size() > raw_bytes(code)) begin
      send_plain(patch, round_number, code, events, int'(CODING_RAW), refuse);
      return;
    end
    send_data(patch, round_number, code, events, int'(CODING_PAIR), bytes, previous, seq_next,
              refuse);
    seq_next = (seq_next + 1) % 128;
  endtask

  task automatic send_plain(int patch, int round_number, int code, index_list_t events, int coding,
                            int refuse);
    byte unsigned bytes[$];
    index_list_t  none;
    coding = encode(coding, code, events, bytes);
    send_data(patch, round_number, code, events, coding, bytes, none, seq_next, refuse);
    seq_next = (seq_next + 1) % 128;
  endtask

  // Round change once reconstruction has gone quiet: every expected cell,
  // reservation, release and report seen, nothing offered, the front end
  // waiting for a head, and the PAIR engine and the reference store empty.
  // Waiting a fixed 60 cycles instead made most of the run idle cycles, which
  // the unoptimized unit-test build of the coverage simulator spends much time on.
  task automatic settle();
    int quiet;
    idle_words();
    quiet = 0;
    while (quiet < SettleCycles) begin
      @(posedge clk);
      if (expected.size() == 0 && expect_reserve.size() == 0 && expect_release.size() == 0 &&
          expect_report.size() == 0 && answers.size() == 0 && !seg_valid &&
          dut.state_q == 0 && !dut.pair_busy && !dut.pair_owns && dut.reference_settled) begin
        quiet++;
      end else begin
        quiet = 0;
      end
    end
  endtask

  task automatic next_round();
    settle();
    current_round <= current_round + 1'b1;
    @(posedge clk);
    for (int p = 0; p < 16; p++) ref_valid[(int'(current_round))%4][p] = 1'b0;
  endtask

  task automatic set_round(int value);
    settle();
    current_round <= 16'(value);
    @(posedge clk);
    ref_clear_all();
  endtask

  function automatic index_list_t list_of(int a[]);
    index_list_t made;
    foreach (a[i]) made.push_back(a[i]);
    return made;
  endfunction

  // ---------------------------------------------------------------------------
  // Directed cases
  // ---------------------------------------------------------------------------

  function automatic void check_bytes(string what, byte unsigned got[$], byte unsigned want[$]);
    bit same;
    same = (got.size() == want.size());
    foreach (want[i]) if (same && got[i] != want[i]) same = 1'b0;
    tb_check(same, $sformatf("%s: encoder gives %p, the specification %p", what, got, want));
  endfunction

  task automatic directed();
    index_list_t previous;
    index_list_t events;
    index_list_t many;
    byte unsigned bytes[$];
    int base;

    // Worked examples at d = 5, D(r - 1) = {2, 7, 11, 20}
    previous = list_of('{2, 7, 11, 20});
    void'(encode_pair(2, previous, previous, -1, bytes));
    check_bytes("NONE example", bytes, '{8'h78});
    events = list_of('{7, 11, 15, 16});
    tb_check(encode_pair(2, previous, events, -1, bytes) == 2, "example inner coding RICE2");
    check_bytes("RICE2 example", bytes, '{8'hB2, 8'h1B});
    void'(encode(2, 2, events, bytes));
    check_bytes("independent RICE2 example", bytes, '{8'h6D, 8'hE3});

    // Both examples decoded into records (patch 0)
    base = int'(current_round) + 10;
    set_round(base);
    send_plain(0, base, 2, previous, 2, 0);
    next_round();
    send_pair(0, base + 1, 2, previous, previous, -1, 0);
    next_round();
    send_pair(0, base + 2, 2, previous, events, -1, 0);

    // Into bitmap words (patch 1) and records (patch 4) at d = 3, 5 and 25
    foreach (distance_codes[i]) begin
      index_list_t first;
      index_list_t second;
      int code;
      code = distance_codes[i];
      set_round(base + 100 * code);
      first  = next_events(code, first, 0, 60);
      second = next_events(code, first, 50, 30);
      send_plain(1, base + 100 * code, code, first, 1, 0);
      send_plain(4, base + 100 * code, code, first, 3, 0);
      next_round();
      send_pair(1, base + 100 * code + 1, code, first, second, -1, 0);
      send_pair(4, base + 100 * code + 1, code, first, second, -1, 0);
    end

    // A reference of 100 events at d = 25: the mask runs into the second
    // payload word, and the walk waits for it (record and bitmap ports)
    set_round(base + 1500);
    many.delete();
    for (int i = 0; i < 100; i++) many.push_back(6 * i + 1);
    events.delete();
    for (int i = 0; i < 100; i += 2) events.push_back(6 * i + 1);
    events.push_back(602);
    events.push_back(610);
    send_plain(4, base + 1500, 12, many, 1, 0);
    send_plain(1, base + 1500, 12, many, 3, 0);
    next_round();
    send_pair(4, base + 1501, 12, many, events, -1, 0);
    send_pair(1, base + 1501, 12, many, events, -1, 0);
    many.delete();

    // NONE at d = 3 to 11: every second of up to six events repeats
    for (int code = 1; code <= 5; code++) begin
      index_list_t first;
      index_list_t second;
      set_round(base + 2000 + 10 * code);
      for (int i = 0; i < 6; i++) if (i * 3 + 1 < stabilizers(code)) first.push_back(i * 3 + 1);
      for (int i = 0; i < first.size(); i += 2) second.push_back(first[i]);
      send_plain(4, base + 2000 + 10 * code, code, first, 1, 0);
      send_plain(1, base + 2000 + 10 * code, code, first, 1, 0);
      next_round();
      send_pair(4, base + 2001 + 10 * code, code, first, second, 0, 0);
      send_pair(1, base + 2001 + 10 * code, code, first, second, 0, 0);
    end

    // Design review row 20: d = 25, six events, three repeats and three new
    // ones, a 5-byte payload that holds two cells
    set_round(base + 3000);
    previous = list_of('{10, 100, 200, 300, 400, 500});
    events   = list_of('{10, 200, 400, 450, 460, 470});
    send_plain(0, base + 3000, 12, previous, 1, 0);
    next_round();
    send_pair(0, base + 3001, 12, previous, events, 1, 0);

    // Missing reference, distance mismatch, mask that does not fit
    set_round(base + 4000);
    next_round();
    send_pair(0, base + 4001, 5, list_of('{1, 2}), list_of('{1, 2}), -1, 0);
    send_plain(0, base + 4000, 5, list_of('{1, 2, 3}), 1, 0);
    send_pair(0, base + 4001, 6, list_of('{1, 2, 3}), list_of('{1, 2, 3}), -1, 0);
    for (int i = 0; i < 12; i++) many.push_back(i + 1);
    send_plain(4, base + 4000, 12, many, 1, 0);
    bytes = '{8'h00};
    send_data(4, base + 4001, 12, many, int'(CODING_PAIR), bytes, many, seq_next, 0);
    seq_next++;

    // The strobe of round q clears slot q mod 4 of every patch
    set_round(base + 5000);
    send_plain(0, base + 5000, 3, list_of('{5, 9}), 1, 0);
    send_plain(7, base + 5000, 3, list_of('{6}), 1, 0);
    for (int i = 0; i < 3; i++) next_round();
    settle();
    tb_check(dut.u_feed.u_ref.tags_q[(base+5000)%4][0].valid && dut.u_feed.u_ref.tags_q[(base+5000)%4][7].valid,
             "slot of round r invalid in round r + 3");
    next_round();
    repeat (2) @(posedge clk);
    tb_check(!dut.u_feed.u_ref.tags_q[(base+5000)%4][0].valid && !dut.u_feed.u_ref.tags_q[(base+5000)%4][7].valid,
             "slot of round r still valid after the strobe of round r + 4");

    // A round counter write clears every slot
    set_round(base + 5100);
    send_plain(0, base + 5100, 3, list_of('{5, 9}), 1, 0);
    next_round();
    settle();
    clear_force <= 1'b1;
    @(posedge clk);
    clear_force <= 1'b0;
    ref_clear_all();
    send_pair(0, base + 5101, 3, list_of('{5, 9}), list_of('{5}), -1, 0);

    // L = 3P: the retransmission of round r - 1 comes after the originals of
    // r and r + 1 and decodes from the older slot
    set_round(base + 6000);
    send_plain(6, base + 6000, 4, list_of('{3, 30, 60}), 1, 0);
    next_round();
    next_round();
    send_plain(6, base + 6002, 4, list_of('{3, 60, 61}), 2, 0);
    next_round();
    send_pair(6, base + 6003, 4, list_of('{3, 60, 61}), list_of('{61, 70}), -1, 0);
    send_pair(6, base + 6001, 4, list_of('{3, 30, 60}), list_of('{3, 60}), -1, 0);

    // Back to back: a retransmission of r - 1 right before the original of r
    set_round(base + 7000);
    send_plain(6, base + 7000, 12, list_of('{3, 330, 600}), 1, 0);
    send_plain(5, base + 7000, 12, list_of('{4, 331, 601}), 1, 0);
    next_round();
    next_round();
    send_pair(6, base + 7001, 12, list_of('{3, 330, 600}), list_of('{3, 600, 601}), -1, 0);
    send_pair(6, base + 7002, 12, list_of('{3, 600, 601}), list_of('{600, 601}), -1, 0);
    send_pair(5, base + 7001, 12, list_of('{4, 331, 601}), list_of('{4, 601, 602}), -1, 0);
    send_pair(5, base + 7002, 12, list_of('{4, 601, 602}), list_of('{4}), -1, 0);

    // A disabled entry and an overflow refusal still write the reference
    set_round(base + 8000);
    send_plain(13, base + 8000, 2, list_of('{4, 8}), 1, 0);
    send_plain(0, base + 8000, 2, list_of('{4, 8}), 1, 1);
    send_plain(4, base + 8000, 2, list_of('{4, 8, 11}), 2, 2);
    next_round();
    send_pair(13, base + 8001, 2, list_of('{4, 8}), list_of('{8, 9}), -1, 0);
    send_pair(0, base + 8001, 2, list_of('{4, 8}), list_of('{8, 9}), -1, 2);
    send_pair(4, base + 8001, 2, list_of('{4, 8, 11}), list_of('{8, 11, 12}), -1, 1);
    next_round();
    map[13].enable = 1'b1;
    send_pair(13, base + 8002, 2, list_of('{8, 9}), list_of('{8, 9, 10}), -1, 0);
    send_pair(0, base + 8002, 2, list_of('{8, 9}), list_of('{9}), -1, 0);
    send_pair(4, base + 8002, 2, list_of('{8, 11, 12}), list_of('{11}), -1, 0);
    settle();
    map[13].enable = 1'b0;

    // An aged segment writes nothing
    set_round(base + 9000);
    send_plain(0, base + 9000, 2, list_of('{4, 8}), 1, 0);
    for (int i = 0; i < 3; i++) next_round();
    send_plain(0, base + 9000, 2, list_of('{7}), 1, 0);
    send_pair(0, base + 9001, 2, list_of('{4, 8}), list_of('{8}), -1, 0);
  endtask

  // ---------------------------------------------------------------------------
  // Pace: 16 PAIR segments back to back, printed against a plain burst
  // ---------------------------------------------------------------------------

  longint cycle_count;

  always @(posedge clk) cycle_count++;

  task automatic pace_burst(int code, int fresh_permille);
    index_list_t first[16];
    index_list_t second[16];
    longint start;
    longint plain_cycles;
    longint pair_cycles;
    int bytes_total;
    int events_total;
    set_round(int'(current_round) + 100);
    for (int p = 0; p < 16; p++) begin
      first[p]  = next_events(code, first[p], 0, fresh_permille);
      second[p] = next_events(code, first[p], 50, fresh_permille / 2);
      events_total += second[p].size();
    end
    settle();
    start = cycle_count;
    for (int p = 0; p < 16; p++) send_plain(p, int'(current_round), code, first[p], 3, 0);
    idle_words();
    while (expected.size() != 0) @(posedge clk);
    plain_cycles = cycle_count - start;
    next_round();
    start = cycle_count;
    for (int p = 0; p < 16; p++) begin
      byte unsigned bytes[$];
      void'(encode_pair(code, first[p], second[p], -1, bytes));
      bytes_total += bytes.size();
      send_pair(p, int'(current_round), code, first[p], second[p], -1, 0);
    end
    idle_words();
    while (expected.size() != 0) @(posedge clk);
    pair_cycles = cycle_count - start;
    $display(
        "pace d = %0d: 16 RICE3 segments %0d cycles, 16 PAIR segments %0d cycles (%0d events, %0d payload bytes)",
        2 * code + 1, plain_cycles, pair_cycles, events_total, bytes_total);
  endtask

  // ---------------------------------------------------------------------------
  // Pace rule: a burst of PAIR segments on record ports against the
  // architecture's pace, one cycle per word in the reference's mask plus a
  // quarter cycle per event, from the model's own events
  // ---------------------------------------------------------------------------

  // Cycles of the burst's first head, sizing and reservation and of the last
  // segment's records through the mapper and packer, which no later segment
  // overlaps, and the cycles per segment that the rule does not count, in
  // halves: a word that holds new events only goes through the decoder in a
  // cycle of its own (about 1.5 such words per segment at 1%, d = 25), and the
  // engine's start-up that the next segment does not overlap takes one
  localparam int PaceFill = 20;
  localparam int PaceSlackHalves = 3;

  function automatic int mask_words(index_list_t events);
    bit [KSC_MAX_BEATS-1:0] words;
    int total;
    words = '0;
    foreach (events[i]) words[events[i]/64] = 1'b1;
    total = 0;
    foreach (words[w]) total += int'(words[w]);
    return total;
  endfunction

  task automatic pace_rule(int code, int fresh_permille, int repeat_percent);
    index_list_t first[16];
    index_list_t second[16];
    ksc_map_entry_t saved[KSC_MAX_PATCHES];
    longint start;
    longint cycles;
    int budget;
    int words_total;
    int events_total;
    int pairs_before;
    foreach (saved[p]) saved[p] = map[p];
    for (int p = 0; p < 16; p++) map[p].bitmap = 1'b0;
    set_round(int'(current_round) + 100);
    for (int p = 0; p < 16; p++) begin
      first[p]  = next_events(code, first[p], 0, fresh_permille);
      second[p] = next_events(code, first[p], repeat_percent, fresh_permille / 2);
    end
    for (int p = 0; p < 16; p++) send_plain(p, int'(current_round), code, first[p], 3, 0);
    next_round();
    budget = PaceFill + (16 * PaceSlackHalves) / 2;
    words_total = 0;
    events_total = 0;
    for (int p = 0; p < 16; p++) begin
      budget += mask_words(first[p]) + (second[p].size() + 3) / 4;
      words_total += mask_words(first[p]);
      events_total += second[p].size();
    end
    pairs_before = expect_pairs;
    start = cycle_count;
    for (int p = 0; p < 16; p++) begin
      send_pair(p, int'(current_round), code, first[p], second[p], -1, 0);
    end
    idle_words();
    while (expected.size() != 0 || expect_release.size() != 0) @(posedge clk);
    cycles = cycle_count - start;
    tb_check(expect_pairs - pairs_before == 16, $sformatf(
             "pace rule: %0d of 16 segments sent as PAIR", expect_pairs - pairs_before));
    tb_check(cycles <= budget, $sformatf(
             "pace rule d = %0d: 16 PAIR segments took %0d cycles, the pace gives %0d (%0d mask words, %0d events, %0d cycles of fill and %0d.%0d per segment)",
             2 * code + 1, cycles, budget, words_total, events_total, PaceFill, PaceSlackHalves / 2,
             5 * (PaceSlackHalves % 2)));
    $display("pace rule d = %0d: 16 PAIR segments %0d cycles against %0d (%0d mask words, %0d events)",
             2 * code + 1, cycles, budget, words_total, events_total);
    settle();
    foreach (saved[p]) map[p] = saved[p];
  endtask

  // ---------------------------------------------------------------------------
  // Bitmap PAIR segment with merged words ready before its payload ends
  // ---------------------------------------------------------------------------

  // Counted in every run: cycles in which the PAIR engine holds merged words
  // of a bitmap segment while the front end still takes its payload
  int early_held;

  always @(posedge clk) begin
    if (rst_n && dut.pair_out_valid && dut.bitmap_q && !dut.from_pair_q && !dut.pair_owns) begin
      early_held++;
    end
  end

  // One reference event in word 0 and new events on every bit of words 1 to 3,
  // in RICE2 (75 payload bytes at d = 25). The first new event already lies
  // past word 0, so the engine merges word 0 early and holds it during the
  // last three payload words. The bitmap cells must still start with it.
  task automatic early_bitmap();
    index_list_t previous;
    index_list_t events;
    byte unsigned bytes[$];
    int round_number;
    previous = list_of('{1});
    events = list_of('{1});
    for (int i = 64; i < 256; i++) events.push_back(i);
    tb_check(encode_pair(12, previous, events, -1, bytes) == 2 && bytes.size() == 75,
             $sformatf("early bitmap case: %0d payload bytes, expected 75 in RICE2", bytes.size()));

    set_round(int'(current_round) + 100);
    round_number = int'(current_round);
    send_plain(1, round_number, 12, previous, 1, 0);
    next_round();
    send_pair(1, round_number + 1, 12, previous, events, -1, 0);
    settle();
    tb_check(early_held > 0,
             "no merged word of a bitmap PAIR segment was ready before its payload ended");
  endtask

  // ---------------------------------------------------------------------------
  // Reference tag set in the cycle of its lookup
  // ---------------------------------------------------------------------------

  // Front end states (the head, a PAIR segment waiting for its reference and
  // its sizing cycle)
  localparam int FrontHead = 0;
  localparam int FrontPairWait = 9;
  localparam int FrontPairSize = 10;

  // Checked in every run. When the store sets the tag of the lookup's patch
  // in the cycle of the lookup and no other capture of that patch is in the
  // store or waits in the PAIR engine, the front end takes the tag at once
  // and sizes the segment in the next cycle. We count these cycles by whether
  // the store's other bitmap was idle or held another patch.
  int bypass_alone;
  int bypass_beside;
  bit bypass_due;
  logic [KSC_PATCH_W-1:0] waiting_patch;

  always @(posedge clk) begin
    bit looking;
    bit drained;
    bit other_idle;
    bit other_holds;
    logic [KSC_PATCH_W-1:0] patch;
    logic [15:0] age;
    if (bypass_due) begin
      tb_check(dut.state_q == FrontPairSize, $sformatf(
               "PAIR segment of patch %0d waited although the store set its reference tag in the cycle of the lookup",
               waiting_patch));
    end
    bypass_due = 1'b0;
    age = current_round - seg.desc.round;
    looking = 1'b0;
    patch = waiting_patch;
    if (rst_n && dut.state_q == FrontHead && seg_valid && seg.desc.coding == CODING_PAIR &&
        seg.desc.status inside {REC_DATA, REC_DATA_RESET} && age < 16'd3) begin
      looking = 1'b1;
      patch = seg.desc.patch;
    end else if (rst_n && dut.state_q == FrontPairWait) begin
      looking = 1'b1;
    end
    drained = dut.u_feed.u_ref.drain_done &&
        dut.u_feed.u_ref.patch_q[dut.u_feed.u_ref.drain_q] == patch;
    other_idle = dut.u_feed.u_ref.state_q[!dut.u_feed.u_ref.drain_q] == 0;
    other_holds = !other_idle && dut.u_feed.u_ref.patch_q[!dut.u_feed.u_ref.drain_q] == patch;
    if (looking && drained && !other_holds && !(dut.pair_pending && dut.pair_patch == patch)) begin
      bypass_due = 1'b1;
      if (other_idle) bypass_alone++;
      else bypass_beside++;
    end
    if (looking) waiting_patch = patch;
  end

  // A reference of round r - 1 whose last word goes into the store just as
  // the PAIR segment of round r waits for it, at d = 25 with one event in
  // each of the first 1 to 10 words, so the store drains for as many cycles.
  // With a short segment of another patch in between, the store's other
  // bitmap holds that patch at the time.
  task automatic bypass_cases();
    index_list_t previous;
    index_list_t events;
    int round_number;
    for (int beside = 0; beside < 2; beside++) begin
      for (int words = 1; words <= 10; words++) begin
        previous.delete();
        for (int w = 0; w < words; w++) previous.push_back(64 * w + 5);
        events = previous[1:$];
        events.push_front(3);
        set_round(int'(current_round) + 100);
        next_round();
        round_number = int'(current_round);
        send_plain(6, round_number - 1, 12, previous, 1, 0);
        if (beside != 0) send_plain(8, round_number, 12, list_of('{7}), 1, 0);
        send_pair(6, round_number, 12, previous, events, -1, 0);
      end
    end
    settle();
    $display("reference tags taken in the cycle they were set: %0d with the other bitmap idle, %0d beside another patch",
             bypass_alone, bypass_beside);
    tb_check(bypass_alone > 0, "no PAIR lookup met its reference tag being set with the other bitmap idle");
    tb_check(bypass_beside > 0,
             "no PAIR lookup met its reference tag being set while the other bitmap held another patch");
  endtask

  // A PAIR NONE segment padded with zeros to the RAW bytes of its distance.
  // The transmitter never pads one, but the field rules take any length up to
  // RAW and the decoder must ignore the padding after the mask. At d = 23
  // (n = 528, W = 12) events 264 and 280 are Z stabilizers at (x, y) = (0, 0)
  // and (4, 1), on a record port (patch 0) and a bitmap port (patch 1).
  task automatic padded_none();
    index_list_t previous;
    index_list_t later;
    byte unsigned bytes[$];
    ksc_cell_record_t record;
    int round_number;

    record = index_record(11, 264);
    tb_check(raw_bytes(11) == 66 && record.stype == 1'b1 && record.x == 0 && record.y == 0,
             "testbench: layout of index 264 at d = 23");
    record = index_record(11, 280);
    tb_check(record.stype == 1'b1 && record.x == 4 && record.y == 1,
             "testbench: layout of index 280 at d = 23");

    previous = list_of('{264, 280});
    later = list_of('{264, 300});
    bytes = '{8'h18};
    repeat (65) bytes.push_back(8'h00);

    for (int patch = 0; patch < 2; patch++) begin
      set_round(int'(current_round) + 100);
      round_number = int'(current_round);
      send_plain(patch, round_number, 11, previous, int'(CODING_SPARSE), 0);
      next_round();
      send_data(patch, round_number + 1, 11, previous, int'(CODING_PAIR), bytes, previous, seq_next, 0);
      seq_next = (seq_next + 1) % 128;
      next_round();
      send_pair(patch, round_number + 2, 11, previous, later, -1, 0);
    end
  endtask

  // ---------------------------------------------------------------------------
  // PAIR payloads padded to the RAW bytes
  // ---------------------------------------------------------------------------

  // Round r + 1 coded as PAIR against round r, its payload padded to the RAW
  // bytes of the distance: zeros after NONE (inner code 0 or 7) and SPARSE,
  // ones after RICE. The events are those of the round as the rules read the
  // payload, so the padding adds none.
  task automatic send_padded(int patch, int round_number, int code, index_list_t previous,
                             index_list_t events, int inner);
    byte unsigned bytes[$];
    int coded;
    coded = encode_pair(code, previous, events, inner, bytes);
    tb_check(coded == inner || (coded == 0 && inner == 7), $sformatf(
             "padded case: inner coding %0d, expected %0d", coded, inner));
    if (inner == 7) bytes[0] = bytes[0] | 8'h07;
    tb_check(bytes.size() <= raw_bytes(code), $sformatf(
             "padded case: %0d payload bytes before padding, RAW holds %0d", bytes.size(),
             raw_bytes(code)));
    while (bytes.size() < raw_bytes(code)) begin
      bytes.push_back((inner >= 2 && inner <= 6) ? 8'hFF : 8'h00);
    end
    send_data(patch, round_number, code, events, int'(CODING_PAIR), bytes, previous, seq_next, 0);
    seq_next = (seq_next + 1) % 128;
  endtask

  // One case on a record port (patch 0) and on a bitmap port (patch 1): round
  // r of the patch and of patch 4, then in round r + 1 the padded segment and
  // right behind it a short PAIR segment of patch 4
  task automatic padded_case(int code, index_list_t previous, index_list_t events, int inner);
    index_list_t follow_first;
    index_list_t follow_second;
    int round_number;
    follow_first  = list_of('{3, 6});
    follow_second = list_of('{6, 7});
    for (int patch = 0; patch < 2; patch++) begin
      set_round(int'(current_round) + 100);
      round_number = int'(current_round);
      send_plain(patch, round_number, code, previous, int'(CODING_SPARSE), 0);
      send_plain(4, round_number, code, follow_first, int'(CODING_SPARSE), 0);
      next_round();
      send_padded(patch, round_number + 1, code, previous, events, inner);
      send_pair(4, round_number + 1, code, follow_first, follow_second, -1, 0);
    end
  endtask

  task automatic padded_cases();
    index_list_t many;
    index_list_t some;
    byte unsigned bytes[$];

    // d = 23 (66 RAW bytes): SPARSE {264, 280}, then PAIR NONE with mask 11,
    // the payload 18 and 65 zero bytes
    void'(encode_pair(11, list_of('{264, 280}), list_of('{264, 280}), 0, bytes));
    check_bytes("NONE at d = 23", bytes, '{8'h18});
    tb_check(raw_bytes(11) == 66, "RAW bytes at d = 23");
    padded_case(11, list_of('{264, 280}), list_of('{264, 280}), 0);

    // d = 3, where the one RAW byte leaves no word of padding, d = 9, and
    // inner code 7, which reads as NONE
    padded_case(1, list_of('{2, 5}), list_of('{5}), 0);
    padded_case(4, list_of('{2, 5}), list_of('{5}), 0);
    padded_case(4, list_of('{2, 5}), list_of('{2}), 7);

    // d = 25 with 100 reference events: the mask ends in the second payload
    // word, which must still be taken, and eight words of padding follow
    for (int i = 0; i < 100; i++) many.push_back(6 * i + 1);
    for (int i = 0; i < 100; i += 3) some.push_back(6 * i + 1);
    padded_case(12, many, some, 0);

    // Inner SPARSE and RICE2 at d = 23: the zero fields stop SPARSE, and
    // RICE ends in the run of ones
    padded_case(11, list_of('{264, 280}), list_of('{264, 300, 301}), 1);
    padded_case(11, list_of('{264, 280}), list_of('{264, 300, 301}), 2);
    settle();
  endtask

  // ---------------------------------------------------------------------------
  // Random rounds
  // ---------------------------------------------------------------------------

  task automatic random_rounds(int rounds, int refuse_percent);
    index_list_t last_events[16];
    int last_round[16];
    int code_of[16];
    int sent[16];
    int order[$];
    for (int p = 0; p < 16; p++) order.push_back(p);
    for (int p = 0; p < 16; p++) begin
      code_of[p] = $urandom_range(12, 1);
      sent[p] = 0;
    end
    set_round(int'(current_round) + 50);
    for (int r = 0; r < rounds; r++) begin
      int round_number;
      round_number = int'(current_round);
      if ($urandom_range(99, 0) < 3) begin
        set_round($urandom_range(65535, 0));
        round_number = int'(current_round);
      end
      order.shuffle();
      for (int k = 0; k < 12; k++) begin
        int patch;
        int refuse;
        int pick;
        index_list_t events;
        patch  = order[k];
        refuse = ($urandom_range(99, 0) < refuse_percent) ? $urandom_range(2, 1) : 0;
        if ($urandom_range(99, 0) < 5) code_of[patch] = $urandom_range(12, 1);
        events = next_events(code_of[patch], last_events[patch], 60, $urandom_range(3, 0) * 10);
        pick   = $urandom_range(9, 0);
        if (pick < 6 && sent[patch] != 0) begin
          send_pair(patch, round_number, code_of[patch], last_events[patch], events, $urandom_range(
                    6, 0) - 1, refuse);
        end else begin
          send_plain(patch, round_number, code_of[patch], events, $urandom_range(6, 0), refuse);
        end
        last_events[patch] = events;
        last_round[patch] = round_number;
        sent[patch] = 1;
      end
      next_round();
    end
  endtask

  // ---------------------------------------------------------------------------
  // Run
  // ---------------------------------------------------------------------------

  initial begin
    int seed;
    int rounds;
    int refuse_percent;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 300;
    if (!$value$plusargs("refuse=%d", refuse_percent)) refuse_percent = 5;
    void'($urandom(seed));

    answer_next = 1'b1;
    reserved_open = 0;
    seq_next = 0;
    seg_valid = 1'b0;
    seg = '0;
    current_round = 16'd100;
    clear_force = 1'b0;
    ref_clear_all();
    for (int p = 0; p < KSC_MAX_PATCHES; p++) begin
      map[p].enable = (p != 13);
      map[p].bitmap = (p % 4 == 1);
      map[p].slot   = KSC_SLOT_W'(15 - p);
      map[p].port   = KSC_PORT_W'(p % 8);
    end
    version = '0;
    version.old_valid = 1'b1;

    u_clock.release_reset(4);
    @(posedge clk);
    @(posedge clk);
    ref_clear_all();

    if ($test$plusargs("rule_pace")) begin
      // d = 25 at about 1% and 3%, half of the events repeats
      pace_rule(12, 10, 50);
      pace_rule(12, 30, 50);
      pace_rule(12, 30, 90);
    end else if ($test$plusargs("early_bitmap")) begin
      early_bitmap();
    end else if ($test$plusargs("bypass")) begin
      bypass_cases();
    end else if ($test$plusargs("padded_none")) begin
      padded_none();
    end else if ($test$plusargs("padded")) begin
      padded_cases();
    end else begin
      directed();
    end
    if ($test$plusargs("pace")) begin
      pace_burst(12, 10);
      pace_burst(12, 40);
      pace_burst(5, 10);
    end
    random_rounds(rounds, refuse_percent);
    settle();

    tb_check(expected.size() == 0, $sformatf("%0d expected cells never came", expected.size()));
    tb_check(expect_reserve.size() == 0, "expected reservations never came");
    tb_check(expect_release.size() == 0, "expected releases never came");
    tb_check(expect_report.size() == 0, $sformatf(
             "%0d expected reports never came", expect_report.size()));
    tb_check(answers.size() == 0, $sformatf("%0d reservation attempts never came", answers.size()));
    tb_check(reserved_open == 0, $sformatf("%0d reserved cells left open", reserved_open));
    tb_check(pairs_seen == expect_pairs, $sformatf(
             "%0d PAIR pulses, expected %0d", pairs_seen, expect_pairs));
    tb_check(references_seen == expect_references, $sformatf(
             "%0d REFERENCE pulses, expected %0d", references_seen, expect_references));
    tb_check(disabled_seen == expect_disabled, $sformatf(
             "%0d disabled pulses, expected %0d", disabled_seen, expect_disabled));
    tb_check(aged_seen == expect_aged, $sformatf(
             "%0d aged pulses, expected %0d", aged_seen, expect_aged));
    tb_check(overflow_seen == expect_overflow, $sformatf(
             "%0d overflow pulses, expected %0d", overflow_seen, expect_overflow));
    if (!$test$plusargs("rule_pace") && !$test$plusargs("early_bitmap") && !$test$plusargs("bypass") &&
        !$test$plusargs("padded")) begin
      tb_check(older_slot_decodes > 0, "no PAIR segment decoded from the older slot");
    end

    $display("PAIR decoded %0d, erased %0d, from the older slot %0d, cells %0d, %0d cycles",
             pair_decoded, pair_erased, older_slot_decodes, cells_seen, cycle_count);
    tb_finish();
  end

  // Cycle watchdog
  initial begin
    int limit;
    if (!$value$plusargs("watchdog=%d", limit)) limit = 20_000_000;
    repeat (limit) @(posedge clk);
    tb_error("time-out");
    tb_finish();
  end

endmodule
