// Release unit test: a timebase model and a cell driver in front of one port,
// checked against a model of the release rules written from the interface
// specification (sections "Timebase and release", "Port beats", "Decoder stalls")
`timescale 1ns / 1ps

module tb_ksc_rx_release;

  import ksc_pkg::*;
  import tb_ksc_common_pkg::*;

  localparam int unsigned Cutoff = KSC_CUTOFF_CYCLES;
  localparam int unsigned Depth = KSC_RELEASE_DEPTH;
  localparam longint CycleMask = (64'd1 << KSC_CYCLE_W) - 1;

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------

  logic clk;
  logic rst_n;
  logic cell_valid;
  ksc_cell_t drive_cell;
  logic [KSC_CYCLE_W-1:0] cycle;
  logic [KSC_ROUND_W-1:0] round;
  logic [KSC_ROUND_W-1:0] round_index;
  logic strobe;
  logic [KSC_OPEN_ROUNDS-1:0][KSC_CYCLE_W-1:0] due;
  logic [KSC_OPEN_ROUNDS-1:0] slot_valid;
  ksc_rx_version_t version;
  logic [KSC_SLOTS-1:0] slots_used;
  logic enable;
  logic [9:0] credit_return;
  logic tvalid;
  logic tready;
  logic [KSC_WORD_W-1:0] tdata;
  ksc_port_user_t tuser;
  logic tlast;
  logic [KSC_PORT_COUNTERS-1:0] count;
  logic fault;

  ksc_rx_release #(
      .PORT(0)
  ) dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .cell_valid_i   (cell_valid),
      .cell_i         (drive_cell),
      .cycle_i        (cycle),
      .round_i        (round),
      .round_index_i  (round_index),
      .strobe_i       (strobe),
      .due_i          (due),
      .slot_valid_i   (slot_valid),
      .version_i      (version),
      .slots_old_i    (slots_used),
      .slots_new_i    (slots_used),
      .enable_i       (enable),
      .credit_return_o(credit_return),
      .m_axis_tvalid_o(tvalid),
      .m_axis_tready_i(tready),
      .m_axis_tdata_o (tdata),
      .m_axis_tuser_o (tuser),
      .m_axis_tlast_o (tlast),
      .count_o        (count),
      .fault_o        (fault)
  );

  tb_ksc_clock u_clock (
      .clk_o (clk),
      .rst_no(rst_n)
  );

  // ---------------------------------------------------------------------------
  // Scenario settings
  // ---------------------------------------------------------------------------

  string scenario;
  int period;
  int latency;
  longint start_cycle;
  int start_round;
  int gen_rounds;
  int end_round;
  // A ROUND write during the round of index write_index gives its number to
  // the next strobe
  bit write_on;
  int write_index;
  int write_value;
  bit stall_allowed;
  int words_lost_expected;
  // A pause of the port from round pause_first for pause_rounds rounds: CTRL
  // enable cleared, or with pause_unused every slot of the port unused. The
  // strobes go on, and the rounds of the pause carry no traffic.
  bit pause_on;
  bit pause_unused;
  int pause_first;
  int pause_rounds;
  int resume_items;
  longint watchdog_cycles;
  bit configured;

  bit slot_on[KSC_SLOTS];
  int slot_link[KSC_SLOTS];
  int slot_patch[KSC_SLOTS];
  int slot_code[KSC_SLOTS];
  bit slot_bitmap[KSC_SLOTS];

  function automatic void map_slot(int slot, int link, int patch, int code, bit bitmap);
    slot_on[slot] = 1'b1;
    slot_link[slot] = link;
    slot_patch[slot] = patch;
    slot_code[slot] = code;
    slot_bitmap[slot] = bitmap;
  endfunction

  // ---------------------------------------------------------------------------
  // Layout rules
  // ---------------------------------------------------------------------------

  function automatic int stabilizers(int code);
    int d;
    d = 2 * code + 1;
    return d * d - 1;
  endfunction

  function automatic int event_beats(int code);
    return (stabilizers(code) + 63) / 64;
  endfunction

  // Record of stabilizer index i: type, then row and column within the type
  function automatic ksc_cell_record_t index_record(int code, int index);
    int n;
    int half;
    int width;
    int j;
    ksc_cell_record_t record;
    n = stabilizers(code);
    half = n / 2;
    width = code + 1;
    record.stype = (index >= half);
    j = index % half;
    record.y = KSC_Y_W'(j / width);
    record.x = KSC_X_W'(j % width);
    return record;
  endfunction

  // ---------------------------------------------------------------------------
  // Patch rounds and what the model logged of their arrival
  // ---------------------------------------------------------------------------

  class patch_round_c;
    int round;
    int slot;
    int link;
    int patch;
    int code;
    bit reset;
    bit bitmap;
    int index  [$];
  endclass

  patch_round_c payloads[$];

  typedef struct {
    bit data_on_time;
    int data_id;
    bit started_on_time;
    bit erasure_on_time;
    ksc_release_rec_e erasure_status;
    bit late_expected;
    ksc_release_rec_e late_status;
    int late_link;
    int late_patch;
  } arrival_t;

  arrival_t arrivals[int];

  function automatic int key_of(int strobe_index, int slot);
    return strobe_index * KSC_SLOTS + slot;
  endfunction

  // ---------------------------------------------------------------------------
  // Timebase model
  // ---------------------------------------------------------------------------

  // The model knows each round by its index, the count of strobes, and
  // number_of gives the number that the round carries in its beats
  longint now;
  int round_count;
  int round_number;
  int phase;
  longint ts_of[int];
  int number_of[int];

  function automatic longint due_of(int strobe_index);
    return ts_of[strobe_index] + latency;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now <= start_cycle;
      round_count <= start_round - 1;
      round_number <= start_round - 1;
      phase <= period - 20;
      strobe <= 1'b0;
      due <= '0;
      slot_valid <= '0;
    end else begin
      now <= now + 1;
      if (phase == period - 1) begin
        int next_number;
        next_number = (write_on && round_count == write_index) ? write_value : round_number + 1;
        phase <= 0;
        strobe <= 1'b1;
        round_count <= round_count + 1;
        round_number <= next_number;
        ts_of[round_count+1] = now + 1;
        number_of[round_count+1] = next_number;
        due[(round_count+1)%4] <= KSC_CYCLE_W'((now + 1 + latency) & CycleMask);
        slot_valid[(round_count+1)%4] <= 1'b1;
      end else begin
        phase  <= phase + 1;
        strobe <= 1'b0;
      end
    end
  end

  assign cycle = KSC_CYCLE_W'(now & CycleMask);
  assign round = KSC_ROUND_W'(round_number);
  assign round_index = KSC_ROUND_W'(round_count);

  // ---------------------------------------------------------------------------
  // Cell driver
  // ---------------------------------------------------------------------------

  typedef struct {
    longint at;
    ksc_cell_t drive_cell;
    int round;
    int data_id;
  } send_t;

  send_t sends[$];
  int outstanding;
  int cells_sent;
  int min_free;

  function automatic void schedule(send_t item);
    int place;
    place = sends.size();
    while (place > 0 && sends[place-1].at > item.at) begin
      place--;
    end
    sends.insert(place, item);
  endfunction

  function automatic ksc_cell_t make_cell(ksc_cell_kind_e kind, bit last, int strobe_index,
                                          int slot, int link, int patch, logic [63:0] data);
    ksc_cell_t made;
    made.tag.kind = kind;
    made.tag.last = last;
    made.tag.link = KSC_LINK_W'(link);
    made.tag.patch = KSC_PATCH_W'(patch);
    made.tag.slot = KSC_SLOT_W'(slot);
    made.tag.round_slot = KSC_ROUND_SLOT_W'(strobe_index % 4);
    made.data = data;
    return made;
  endfunction

  function automatic ksc_final_info_t make_info(ksc_release_rec_e status, int count_value, int code,
                                                bit reset);
    ksc_final_info_t info;
    info.status = status;
    info.count = KSC_COUNT_W'(count_value);
    info.distance = KSC_DIST_W'(code);
    info.reset = reset;
    info.reserved = '0;
    return info;
  endfunction

  // Closing cell of a patch round, with the record and its count in the top bits
  function automatic ksc_cell_t final_cell(int strobe_index, int slot, int link, int patch,
                                           ksc_final_info_t info);
    return make_cell(CELL_FINAL, 1'b1, strobe_index, slot, link, patch, {info, 43'd0});
  endfunction

  // Cells of one DATA patch round, as reconstruction sends them
  function automatic void send_data(int strobe_index, int slot, int defects, bit reset,
                                    longint first_at, int spacing);
    patch_round_c payload;
    bit taken[int];
    int id;
    int n;
    int cells;
    longint at;
    send_t item;
    ksc_final_info_t info;
    payload = new();
    payload.round = strobe_index;
    payload.slot = slot;
    payload.link = slot_link[slot];
    payload.patch = slot_patch[slot];
    payload.code = slot_code[slot];
    payload.reset = reset;
    payload.bitmap = slot_bitmap[slot];
    n = stabilizers(payload.code);
    if (defects > n) begin
      defects = n;
    end
    while (payload.index.size() < defects) begin
      int index;
      index = $urandom_range(n - 1, 0);
      if (!taken.exists(index)) begin
        taken[index] = 1'b1;
        payload.index.push_back(index);
      end
    end
    payload.index.sort();
    id = payloads.size();
    payloads.push_back(payload);
    info = make_info(reset ? REC_DATA_RESET : REC_DATA, defects, payload.code, reset);

    at = first_at;
    item.round = strobe_index;
    item.data_id = id;
    if (payload.bitmap) begin
      cells = event_beats(payload.code);
      for (int c = 0; c < cells; c++) begin
        logic [63:0] word;
        word = '0;
        foreach (payload.index[i]) begin
          if (payload.index[i] / 64 == c) begin
            word[payload.index[i]%64] = 1'b1;
          end
        end
        item.at = at;
        item.drive_cell =
            make_cell(CELL_BITMAP, 1'b0, strobe_index, slot, payload.link, payload.patch, word);
        schedule(item);
        at += spacing;
      end
      item.at = at;
      item.drive_cell = final_cell(strobe_index, slot, payload.link, payload.patch, info);
      schedule(item);
    end else if (defects == 0) begin
      item.at = at;
      item.drive_cell = final_cell(strobe_index, slot, payload.link, payload.patch, info);
      schedule(item);
    end else begin
      cells = (defects + 3) / 4;
      for (int c = 0; c < cells; c++) begin
        ksc_defect_cell_t body;
        int records;
        bit last;
        records = (c == cells - 1) ? defects - 4 * c : 4;
        last = (c == cells - 1);
        body = '0;
        body.records = 3'(records);
        for (int i = 0; i < records; i++) begin
          body.record[i] = index_record(payload.code, payload.index[4*c+i]);
        end
        if (last) begin
          body.final_info = info;
        end
        item.at = at;
        item.drive_cell =
            make_cell(CELL_DEFECT, last, strobe_index, slot, payload.link, payload.patch, body);
        schedule(item);
        at += spacing;
      end
    end
  endfunction

  // Cells of one patch round with the cells last at a given cycle
  function automatic int data_cells(int slot, int defects);
    if (slot_bitmap[slot]) begin
      return event_beats(slot_code[slot]) + 1;
    end
    return (defects == 0) ? 1 : (defects + 3) / 4;
  endfunction

  function automatic void send_status(int strobe_index, int slot, ksc_release_rec_e status,
                                      longint at);
    send_t item;
    item.at = at;
    item.round = strobe_index;
    item.data_id = -1;
    item.drive_cell = final_cell(
        strobe_index,
        slot,
        slot_link[slot],
        slot_patch[slot],
        make_info(
            status, 0, slot_code[slot], 1'b0)
    );
    schedule(item);
  endfunction

  // What the model learns when a cell reaches the port
  function automatic void note_arrival(send_t item, longint at);
    int key;
    arrival_t log;
    ksc_final_info_t info;
    bit on_time;
    key = key_of(item.round, int'(item.drive_cell.tag.slot));
    if (arrivals.exists(key)) begin
      log = arrivals[key];
    end else begin
      log = '{default: 0, erasure_status: REC_UNUSED, late_status: REC_UNUSED};
    end
    info = item.drive_cell.data[63-:$bits(ksc_final_info_t)];
    on_time = at < due_of(item.round) - Cutoff;
    if (on_time) begin
      if (item.drive_cell.tag.kind != CELL_FINAL) begin
        log.started_on_time = 1'b1;
      end
      if (item.drive_cell.tag.last) begin
        if (info.status == REC_DATA || info.status == REC_DATA_RESET) begin
          log.data_on_time = 1'b1;
          log.data_id = item.data_id;
        end else begin
          log.erasure_on_time = 1'b1;
          log.erasure_status  = info.status;
        end
      end
    end else if (item.drive_cell.tag.last && !log.late_expected) begin
      log.late_expected = 1'b1;
      log.late_status = info.status;
      log.late_link = int'(item.drive_cell.tag.link);
      log.late_patch = int'(item.drive_cell.tag.patch);
    end
    arrivals[key] = log;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cell_valid <= 1'b0;
      drive_cell <= '0;
      outstanding = 0;
      cells_sent  = 0;
    end else begin
      outstanding -= int'(credit_return);
      if (sends.size() > 0 && sends[0].at <= now + 1 && outstanding < int'(Depth)) begin
        cell_valid <= 1'b1;
        drive_cell <= sends[0].drive_cell;
        note_arrival(sends[0], now + 1);
        outstanding++;
        cells_sent++;
        void'(sends.pop_front());
      end else begin
        cell_valid <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Expected release of one round
  // ---------------------------------------------------------------------------

  typedef struct packed {
    ksc_beat_kind_e kind;
    logic [15:0] round;
    logic last;
    logic [63:0] data;
  } beat_t;

  int records_seen[int];

  function automatic int records_of(ksc_release_rec_e record);
    return records_seen.exists(int'(record)) ? records_seen[int'(record)] : 0;
  endfunction
  int model_erasures;
  int model_budget;
  int model_groups;

  function automatic void expect_round(int strobe_index, output ksc_release_word_t word,
                                       ref beat_t beats[$]);
    int budget;
    logic [15:0] round16;
    round16 = 16'(number_of[strobe_index]);
    budget  = 0;
    beats.delete();
    for (int slot = 0; slot < KSC_SLOTS; slot++) begin
      arrival_t log;
      ksc_release_rec_e record;
      int key;
      key = key_of(strobe_index, slot);
      log = '{default: 0, erasure_status: REC_UNUSED, late_status: REC_UNUSED};
      if (arrivals.exists(key)) begin
        log = arrivals[key];
      end
      if (!slot_on[slot]) begin
        record = REC_UNUSED;
      end else if (log.data_on_time) begin
        record = payloads[log.data_id].reset ? REC_DATA_RESET : REC_DATA;
      end else if (log.started_on_time) begin
        record = REC_LATE;
      end else if (log.erasure_on_time) begin
        record = log.erasure_status;
      end else begin
        record = REC_MISSING;
      end

      if (record == REC_DATA || record == REC_DATA_RESET) begin
        patch_round_c payload;
        int group;
        int defects;
        payload = payloads[log.data_id];
        defects = payload.index.size();
        group   = 1 + (payload.bitmap ? event_beats(payload.code) : (defects + 1) / 2);
        if (budget + group > period - 1) begin
          record = REC_OVERFLOW;
          model_budget++;
        end else begin
          ksc_patch_beat_t header;
          beat_t beat;
          budget += group;
          model_groups++;
          header = '0;
          header.link = KSC_LINK_W'(payload.link);
          header.patch = KSC_PATCH_W'(payload.patch);
          header.round = round16;
          header.distance = KSC_DIST_W'(payload.code);
          header.slot = KSC_SLOT_W'(slot);
          header.reset = payload.reset;
          header.bitmap = payload.bitmap;
          header.count = KSC_COUNT_W'(defects);
          beat.kind = BEAT_PATCH;
          beat.round = round16;
          beat.last = !payload.bitmap && defects == 0;
          beat.data = header;
          beats.push_back(beat);
          if (payload.bitmap) begin
            for (int b = 0; b < event_beats(payload.code); b++) begin
              beat.kind = BEAT_BITMAP;
              beat.last = (b == event_beats(payload.code) - 1);
              beat.data = '0;
              foreach (payload.index[i]) begin
                if (payload.index[i] / 64 == b) begin
                  beat.data[payload.index[i]%64] = 1'b1;
                end
              end
              beats.push_back(beat);
            end
          end else begin
            for (int b = 0; b < (defects + 1) / 2; b++) begin
              ksc_defect_beat_t pair;
              pair = '0;
              for (int h = 0; h < 2; h++) begin
                if (2 * b + h < defects) begin
                  ksc_cell_record_t compact;
                  compact = index_record(payload.code, payload.index[2*b+h]);
                  pair[h].valid = 1'b1;
                  pair[h].stype = compact.stype;
                  pair[h].patch = KSC_PATCH_W'(payload.patch);
                  pair[h].round = round16;
                  pair[h].y = compact.y;
                  pair[h].x = 5'(compact.x);
                end
              end
              beat.kind = BEAT_DEFECT;
              beat.last = (b == (defects + 1) / 2 - 1);
              beat.data = pair;
              beats.push_back(beat);
            end
          end
        end
      end
      if (record != REC_UNUSED && record != REC_DATA && record != REC_DATA_RESET) begin
        model_erasures++;
      end
      if (!records_seen.exists(int'(record))) begin
        records_seen[int'(record)] = 0;
      end
      records_seen[int'(record)]++;
      word[slot] = record;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Port monitor
  // ---------------------------------------------------------------------------

  bit prev_valid;
  bit prev_taken;
  // Words that fell due and wait for the port, oldest first, with their
  // rounds' data beats one after another
  localparam int unsigned WordDepth = 4;
  int pending_round;
  bit pending;
  ksc_release_word_t pending_word;
  int waiting_rounds[$];
  ksc_release_word_t waiting_words[$];
  int waiting_counts[$];
  beat_t waiting_beats[$];
  beat_t pending_beats[$];
  int live_round;
  bit live;
  beat_t live_beats[$];
  int checked_round;

  int words_exact;
  int words_deferred;
  int words_superseded;
  int data_beats;
  int groups_delivered;
  int groups_cut;
  int late_beats;
  int fault_cycles;
  int counted[KSC_PORT_COUNTERS];

  // The head of the waiting words is the one the port must present next
  function automatic void show_head();
    pending = waiting_rounds.size() != 0;
    pending_beats.delete();
    if (pending) begin
      pending_round = waiting_rounds[0];
      pending_word  = waiting_words[0];
      for (int i = 0; i < waiting_counts[0]; i++) begin
        pending_beats.push_back(waiting_beats[i]);
      end
    end
  endfunction

  function automatic void drop_head();
    for (int i = 0; i < waiting_counts[0]; i++) begin
      void'(waiting_beats.pop_front());
    end
    void'(waiting_rounds.pop_front());
    void'(waiting_words.pop_front());
    void'(waiting_counts.pop_front());
  endfunction

  function automatic bit paused(int strobe_index);
    return pause_on && strobe_index >= pause_first && strobe_index < pause_first + pause_rounds;
  endfunction

  // A word that finds four waiting pushes the oldest out
  function automatic void next_word_due(int strobe_index);
    ksc_release_word_t word;
    beat_t beats[$];
    expect_round(strobe_index, word, beats);
    if (waiting_rounds.size() == WordDepth) begin
      words_superseded++;
      drop_head();
    end
    waiting_rounds.push_back(strobe_index);
    waiting_words.push_back(word);
    waiting_counts.push_back(beats.size());
    foreach (beats[i]) begin
      waiting_beats.push_back(beats[i]);
    end
    show_head();
  endfunction

  function automatic void check_late(ksc_late_beat_t beat, logic [15:0] beat_round);
    int found;
    found = -1;
    foreach (arrivals[key]) begin
      if (found < 0 && arrivals[key].late_expected && (key % KSC_SLOTS) == int'(beat.slot) &&
          16'(number_of[key/KSC_SLOTS]) == beat.round) begin
        found = key;
      end
    end
    if (found < 0) begin
      tb_error($sformatf("late beat for round %0d slot %0d not expected", beat.round, beat.slot));
      return;
    end
    if (beat_round != beat.round || int'(beat.link) != arrivals[found].late_link ||
        int'(beat.patch) != arrivals[found].late_patch ||
        beat.status != arrivals[found].late_status || beat.reserved != '0) begin
      tb_error($sformatf("late beat %h (user round %h) does not match the model", beat, beat_round
               ));
    end
    arrivals[found].late_expected = 1'b0;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      bit fresh;
      bit free_before;

      // Words falling due in this cycle
      if (round_count >= start_round && ts_of.exists(round_count)) begin
        for (int r = round_count - 3; r <= round_count; r++) begin
          if (r >= start_round && ts_of.exists(r) && due_of(r) == now && r > checked_round) begin
            checked_round = r;
            if (!paused(r)) begin
              next_word_due(r);
            end
          end
        end
      end

      fresh = tvalid && (!prev_valid || prev_taken);
      free_before = !prev_valid || prev_taken;

      if (pending && free_before) begin
        if (!(fresh && tuser.kind == BEAT_RELEASE)) begin
          tb_error($sformatf("cycle %0d: release word of round %0d expected", now, pending_round));
        end else begin
          if (tuser.round != 16'(number_of[pending_round])) begin
            tb_error(
                $sformatf(
                "release word round %h, expected %h", tuser.round, 16'(number_of[pending_round])));
          end
          if (tdata != pending_word) begin
            tb_error($sformatf(
                     "round %0d release word %h, expected %h", pending_round, tdata, pending_word));
          end
          if (!tlast) begin
            tb_error("release word without TLAST");
          end
          if (now == due_of(pending_round)) begin
            words_exact++;
          end else begin
            words_deferred++;
            if (!stall_allowed) begin
              tb_error($sformatf(
                       "round %0d release word at %0d, T(r) = %0d",
                       pending_round,
                       now,
                       due_of(
                           pending_round
                       )
                       ));
            end
          end
          if (live_beats.size() != 0) begin
            groups_cut++;
            if (!stall_allowed) begin
              tb_error($sformatf(
                       "round %0d still had %0d beats to send at the next release word",
                       live_round,
                       live_beats.size()
                       ));
            end
          end
          live = 1'b1;
          live_round = pending_round;
          live_beats = pending_beats;
          drop_head();
          show_head();
        end
      end else if (fresh) begin
        unique case (tuser.kind)
          BEAT_RELEASE: tb_error($sformatf("cycle %0d: unexpected release word", now));
          BEAT_PATCH, BEAT_DEFECT, BEAT_BITMAP: begin
            data_beats++;
            if (!live || tuser.round != 16'(number_of[live_round])) begin
              tb_error($sformatf("data beat of round %h outside its round", tuser.round));
            end else if (live_beats.size() == 0) begin
              tb_error($sformatf(
                       "round %0d: data beat %h beyond the expected beats", live_round, tdata));
            end else begin
              beat_t want;
              want = live_beats.pop_front();
              if (want.kind != tuser.kind || want.data != tdata || want.last != tlast ||
                  want.round != tuser.round) begin
                tb_error($sformatf(
                         "round %0d: beat kind %0d data %h last %0b, expected %0d %h %0b",
                         live_round,
                         tuser.kind,
                         tdata,
                         tlast,
                         want.kind,
                         want.data,
                         want.last
                         ));
              end
            end
          end
          BEAT_LATE: begin
            if (!tlast) begin
              tb_error("late beat without TLAST");
            end
          end
          default: tb_error($sformatf("beat kind %0d", tuser.kind));
        endcase
      end

      // Handshakes
      if (tvalid && tready) begin
        if (tuser.kind == BEAT_LATE) begin
          late_beats++;
          check_late(ksc_late_beat_t'(tdata), tuser.round);
        end
        if (tlast && (tuser.kind == BEAT_PATCH || tuser.kind == BEAT_DEFECT ||
                      tuser.kind == BEAT_BITMAP)) begin
          groups_delivered++;
        end
      end
      if (tvalid && !tready) begin
        fault_cycles++;
      end
      for (int i = 0; i < KSC_PORT_COUNTERS; i++) begin
        counted[i] += int'(count[i]);
      end
      if (int'(dut.u_store.free_count_o) < min_free) begin
        min_free = int'(dut.u_store.free_count_o);
      end

      prev_valid = tvalid;
      prev_taken = tvalid && tready;
    end
  end

  // ---------------------------------------------------------------------------
  // Traffic per scenario
  // ---------------------------------------------------------------------------

  function automatic ksc_release_rec_e random_erasure();
    ksc_release_rec_e causes[6] = '{
        REC_CORRUPTED,
        REC_DROPPED,
        REC_READOUT,
        REC_INCOMPLETE,
        REC_HISTORY,
        REC_OVERFLOW
    };
    return causes[$urandom_range(5, 0)];
  endfunction

  int near_cases[int];

  function automatic void generate_round(int strobe_index, longint ts);
    longint cut;
    longint release_at;
    int index;
    cut = ts + latency - Cutoff;
    release_at = ts + latency;
    index = strobe_index - start_round;
    if (index < 0 || index >= gen_rounds || paused(strobe_index)) begin
      return;
    end
    case (scenario)
      "basic", "wrap": begin
        for (int slot = 0; slot < KSC_SLOTS; slot++) begin
          int pick;
          longint at;
          if (!slot_on[slot]) continue;
          pick = $urandom_range(99, 0);
          at   = ts + 4 + $urandom_range(60, 0);
          if (pick < 55) begin
            send_data(strobe_index, slot, $urandom_range(40, 0), $urandom_range(99, 0) < 15, at, 1);
          end else if (pick < 80) begin
            send_status(strobe_index, slot, random_erasure(), at);
          end else if (pick < 90) begin
            // Two erasure copies, the later one wins
            send_status(strobe_index, slot, random_erasure(), at);
            send_status(strobe_index, slot, random_erasure(), at + 30);
          end else if (pick < 95) begin
            // Erasure copy, then the data
            send_status(strobe_index, slot, random_erasure(), at);
            send_data(strobe_index, slot, $urandom_range(20, 0), 1'b0, at + 20, 1);
          end
        end
      end
      "late": begin
        int offset;
        int defects;
        longint final_at;
        offset  = (index % 5) - 2;
        defects = (index % 2 == 0) ? 3 : 11;
        // Slot 0: on time
        send_data(strobe_index, 0, $urandom_range(12, 0), 1'b0, ts + 10, 1);
        // Slot 1: final cell from two cycles before to two cycles after the cut-off
        final_at = cut + offset;
        send_data(strobe_index, 1, defects, 1'b0, final_at - (data_cells(1, defects) - 1), 1);
        near_cases[(offset+2)*100+data_cells(1, defects)]++;
        // Slot 2: an erasure just before or just after the cut-off
        send_status(strobe_index, 2, random_erasure(), cut + ((index % 2 == 0) ? -5 : 5));
        // Slot 3: everything after the release word
        send_data(strobe_index, 3, $urandom_range(9, 1), 1'b0, release_at + 20, 1);
        // Slot 5: data on time, then a corrupted copy after the cut-off
        send_data(strobe_index, 5, $urandom_range(6, 0), 1'b0, ts + 30, 1);
        send_status(strobe_index, 5, REC_CORRUPTED, release_at + 40);
        // Slot 12: an erasure on time
        send_status(strobe_index, 12, random_erasure(), ts + 50);
      end
      "reference": begin
        // REFERENCE records against the combining rule: data overrides every
        // erasure cause, and among erasures the latest wins
        longint at;
        at = ts + 6;
        send_status(strobe_index, 0, REC_REFERENCE, at);
        send_status(strobe_index, 1, REC_REFERENCE, at + 2);
        send_data(strobe_index, 1, $urandom_range(12, 0), 1'b0, at + 20, 1);
        send_data(strobe_index, 2, $urandom_range(12, 0), index % 3 == 1, at + 4, 1);
        send_status(strobe_index, 2, REC_REFERENCE, at + 40);
        send_status(strobe_index, 3, random_erasure(), at + 6);
        send_status(strobe_index, 3, REC_REFERENCE, at + 30);
        send_status(strobe_index, 4, REC_REFERENCE, at + 8);
        send_status(strobe_index, 4, random_erasure(), at + 36);
        // After the cut-off: MISSING, and a late beat that carries REFERENCE
        send_status(strobe_index, 5, REC_REFERENCE, cut + 5);
      end
      "stall_late": begin
        // Every fourth round fills its budget of P - 1 beats exactly (twelve
        // slots of 29 beats and slot 12 with 11), so its beats run until
        // T(r + 1). The rounds between carry nothing, which leaves the store
        // to the heavy one.
        longint at;
        at = ts + 4;
        if (index % 4 == 0) begin
          for (int slot = 0; slot < KSC_SLOTS; slot++) begin
            int defects;
            defects = (slot == 12) ? 20 : 56;
            send_data(strobe_index, slot, defects, 1'b0, at, 1);
            at += data_cells(slot, defects);
          end
        end
      end
      "budget": begin
        longint at;
        at = ts + 4;
        for (int slot = 0; slot < KSC_SLOTS; slot++) begin
          int defects;
          defects = (index % 2 == 0) ? $urandom_range(56, 40) : $urandom_range(40, 28);
          send_data(strobe_index, slot, defects, 1'b0, at, 1);
          at += data_cells(slot, defects);
        end
      end
      "bitmap": begin
        longint at;
        int a_first;
        at = ts + 8;
        a_first = index % 2;
        // Slots 2 and 5 from links 0 and 1, cells interleaved
        send_data(strobe_index, 2, $urandom_range(40, 0), index == 3, at + a_first, 2);
        send_data(strobe_index, 5, $urandom_range(40, 0), 1'b0, at + 1 - a_first, 2);
        if (index % 3 == 2) begin
          send_status(strobe_index, 8, random_erasure(), ts + 60);
        end else begin
          send_data(strobe_index, 8, $urandom_range(30, 0), 1'b0, ts + 60, 1);
        end
        send_data(strobe_index, 1, $urandom_range(30, 0), 1'b0, ts + 70, 1);
      end
      "opening": begin
        longint next_ts;
        int kind;
        // One cell of the next round in the very cycle its slot opens, taking
        // turns between a final cell, the first of three defect cells, an
        // erasure and the first bitmap cell
        next_ts = ts + period;
        if (index + 1 < gen_rounds) begin
          ts_of[strobe_index+1] = next_ts;
          kind = (index + 1) % 4;
          unique case (kind)
            0: send_data(strobe_index + 1, 0, 0, 1'b0, next_ts, 1);
            1: send_data(strobe_index + 1, 1, 9, 1'b0, next_ts, 1);
            2: send_status(strobe_index + 1, 2, random_erasure(), next_ts);
            default: send_data(strobe_index + 1, 3, $urandom_range(30, 1), 1'b0, next_ts, 1);
          endcase
        end
        // Slot 4 starts on time and its final cell lands in the cycle before
        // the next strobe
        send_data(strobe_index, 4, 9, 1'b0, ts + 21, (period - 22) / 2);
        send_data(strobe_index, 9, $urandom_range(20, 0), 1'b0, ts + 4 + $urandom_range(60, 0), 1);
      end
      "stall_long", "stall_store": begin
        for (int slot = 0; slot < KSC_SLOTS; slot++) begin
          if (slot_on[slot]) begin
            send_data(strobe_index, slot, $urandom_range(60, 0), 1'b0, ts + 8 + 12 * slot, 1);
          end
        end
      end
      "round_ahead", "round_back": begin
        // Every patch sends data in every round, so the rounds on either side
        // of the ROUND write both hold cells while they are open
        for (int slot = 0; slot < KSC_SLOTS; slot++) begin
          if (slot_on[slot]) begin
            send_data(strobe_index, slot, $urandom_range(24, 1), 1'b0, ts + 4 + 16 * slot, 1);
          end
        end
      end
      "stall", "stall_words": begin
        for (int slot = 0; slot < 6; slot++) begin
          send_data(strobe_index, slot, $urandom_range(40, 10), 1'b0, ts + 4 + 12 * slot, 1);
        end
      end
      "pause", "pause_unused": begin
        for (int slot = 0; slot < KSC_SLOTS; slot++) begin
          if (slot_on[slot]) begin
            send_data(strobe_index, slot, $urandom_range(30, 1), 1'b0, ts + 4 + 12 * slot, 1);
          end
        end
      end
      default: begin
      end
    endcase
  endfunction

  initial begin
    tb_seed_process(1);
    forever @(posedge clk) begin
      if (rst_n && strobe) begin
        generate_round(round_count, now);
      end
    end
  end

  // Items of the first round after the pause that wait at the port in the
  // cycle before its word
  always @(posedge clk) begin
    if (rst_n && pause_on && ts_of.exists(pause_first + pause_rounds) &&
        now == due_of(pause_first + pause_rounds) - 1) begin
      resume_items = int'(dut.u_port.item_count_o);
    end
  end

  // Cells that reached the port in the cycle their round slot opened
  int opening_cells;

  always @(posedge clk) begin
    if (rst_n && strobe && cell_valid &&
        drive_cell.tag.round_slot == round_index[KSC_ROUND_SLOT_W-1:0]) begin
      opening_cells++;
    end
  end

  // Decoder: ready, except in the planned stalls
  longint stall_from[$];
  longint stall_to  [$];

  function automatic void add_stall(longint from, longint to);
    stall_from.push_back(from);
    stall_to.push_back(to);
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tready <= 1'b1;
    end else begin
      bit low;
      low = 1'b0;
      foreach (stall_from[i]) begin
        if (now + 1 >= stall_from[i] && now + 1 < stall_to[i]) begin
          low = 1'b1;
        end
      end
      tready <= !low;
    end
  end

  // ---------------------------------------------------------------------------
  // Run
  // ---------------------------------------------------------------------------

  initial begin
    longint first;
    longint end_at;

    if (!$value$plusargs("scenario=%s", scenario)) begin
      scenario = "basic";
    end
    tb_seed_process(0);

    period = 400;
    latency = 200;
    start_cycle = 0;
    start_round = 0;
    gen_rounds = 12;
    stall_allowed = 1'b0;
    words_lost_expected = 0;
    write_on = 1'b0;
    write_index = 0;
    write_value = 0;
    pause_on = 1'b0;
    pause_unused = 1'b0;
    pause_first = 0;
    pause_rounds = 0;
    resume_items = -1;
    foreach (slot_on[s]) begin
      slot_on[s] = 1'b0;
      slot_link[s] = 0;
      slot_patch[s] = 0;
      slot_code[s] = 1;
      slot_bitmap[s] = 1'b0;
    end

    case (scenario)
      "basic": begin
        map_slot(0, 0, 0, 2, 1'b0);
        map_slot(1, 1, 4, 5, 1'b0);
        map_slot(3, 2, 1, 12, 1'b0);
        map_slot(5, 3, 9, 1, 1'b0);
        map_slot(9, 0, 5, 8, 1'b0);
        map_slot(15, 7, 15, 12, 1'b0);
      end
      "reference": begin
        map_slot(0, 0, 0, 2, 1'b0);
        map_slot(1, 1, 3, 5, 1'b0);
        map_slot(2, 2, 6, 12, 1'b0);
        map_slot(3, 3, 9, 1, 1'b0);
        map_slot(4, 6, 12, 8, 1'b0);
        map_slot(5, 7, 15, 3, 1'b0);
      end
      "wrap": begin
        latency = 700;
        start_round = 16'hFFFC;
        start_cycle = (longint'(1) << KSC_CYCLE_W) - 2600;
        map_slot(0, 0, 0, 2, 1'b0);
        map_slot(4, 5, 6, 9, 1'b0);
        map_slot(7, 7, 15, 12, 1'b0);
      end
      "late": begin
        gen_rounds = 15;
        map_slot(0, 0, 0, 3, 1'b0);
        map_slot(1, 1, 1, 7, 1'b0);
        map_slot(2, 2, 2, 5, 1'b0);
        map_slot(3, 3, 3, 4, 1'b0);
        map_slot(4, 4, 4, 2, 1'b0);
        map_slot(5, 5, 5, 3, 1'b0);
        map_slot(12, 6, 7, 12, 1'b0);
      end
      "stall_late": begin
        // Full budgets with the slot opening again at T(r + 1), so a short
        // stall after the 40-cycle point leaves lists for the drop at T(r + 1)
        period = 360;
        latency = 3 * period;
        stall_allowed = 1'b1;
        for (int s = 0; s < KSC_SLOTS; s++) begin
          map_slot(s, s % 8, s, 12, 1'b0);
        end
      end
      "budget": begin
        period  = 360;
        latency = 300;
        for (int s = 0; s < KSC_SLOTS; s++) begin
          map_slot(s, s % 8, s, 12, 1'b0);
        end
      end
      "bitmap": begin
        latency = 250;
        map_slot(1, 3, 2, 6, 1'b0);
        map_slot(2, 0, 3, 12, 1'b1);
        map_slot(5, 1, 7, 12, 1'b1);
        map_slot(8, 2, 0, 4, 1'b1);
      end
      "opening": begin
        map_slot(0, 0, 0, 2, 1'b0);
        map_slot(1, 1, 4, 5, 1'b0);
        map_slot(2, 2, 1, 3, 1'b0);
        map_slot(3, 3, 9, 4, 1'b1);
        map_slot(4, 4, 2, 6, 1'b0);
        map_slot(9, 5, 7, 8, 1'b0);
      end
      "stall_long", "stall_store": begin
        // Round r's slot opens again at T(r) + P, and bitmap rounds at
        // distance 25 leave many lists to free when a stall cuts them
        period = 360;
        latency = 3 * period;
        gen_rounds = 12;
        stall_allowed = 1'b1;
        for (int s = 0; s < ((scenario == "stall_long") ? 8 : 10); s++) begin
          map_slot(s, s % 8, s, 12, 1'b1);
        end
      end
      "round_ahead", "round_back": begin
        // L > P, and the write during round 4 gives the next strobe number 8
        // (the slot of round 4 by number) or 1 (three rounds back)
        latency = 600;
        gen_rounds = 10;
        write_on = 1'b1;
        write_index = start_round + 4;
        write_value = (scenario == "round_ahead") ? 8 : 1;
        for (int s = 0; s < 8; s++) begin
          map_slot(s, s, 2 * s, 2 + s, s == 5);
        end
      end
      "pause", "pause_unused": begin
        // Rounds 0 to 7 with data, a pause of pause_rounds rounds, then four
        // rounds with data. The first round after the pause lies 2^15 or more
        // rounds past the port's last word, and with pause_unused 2^16 - 2, where
        // the index modulo 2^16 is two behind that word's.
        period = 360;
        latency = 300;
        pause_on = 1'b1;
        pause_unused = (scenario == "pause_unused");
        pause_first = start_round + 8;
        if (!$value$plusargs("pause_rounds=%d", pause_rounds)) begin
          pause_rounds = pause_unused ? 65534 - 1 : 33069;
        end
        gen_rounds = 8 + pause_rounds + 4;
        map_slot(0, 0, 0, 3, 1'b0);
        map_slot(2, 1, 0, 5, 1'b0);
        map_slot(7, 1, 4, 2, 1'b1);
      end
      "stall", "stall_words": begin
        latency = 250;
        gen_rounds = 14;
        stall_allowed = 1'b1;
        for (int s = 0; s < 6; s++) begin
          map_slot(s, s, s + 2, (s == 4) ? 4 : 6 + s, s == 4);
        end
      end
      default: begin
        $fatal(1, "unknown scenario %s", scenario);
      end
    endcase

    slots_used = '0;
    foreach (slot_on[s]) begin
      slots_used[s] = slot_on[s];
    end
    version = '0;
    version.old_valid = 1'b1;
    version.new_valid = 1'b1;
    version.switch_round = 16'(start_round + 3);
    version.switch_index = version.switch_round;
    version.switch_reached = 1'b1;
    version.timing_old.period = KSC_PERIOD_W'(period);
    version.timing_old.latency = KSC_LATENCY_W'(latency);
    version.timing_new = version.timing_old;
    enable = 1'b1;

    checked_round = start_round - 1;
    pending = 1'b0;
    live = 1'b0;
    prev_valid = 1'b0;
    prev_taken = 1'b0;
    min_free = int'(Depth);
    opening_cells = 0;
    model_erasures = 0;
    model_budget = 0;
    model_groups = 0;
    foreach (counted[i]) begin
      counted[i] = 0;
    end

    watchdog_cycles = 64'(gen_rounds + 8) * period + 10_000;
    configured = 1'b1;
    u_clock.release_reset(5);

    // Stalls relative to the release of the first round
    wait (round_count == start_round);
    first = due_of(start_round);
    case (scenario)
      "stall": begin
        add_stall(first + 2 * period + 40, first + 2 * period + 40 + 1100);
        add_stall(first + 7 * period - 3, first + 7 * period + 1);
        add_stall(first + 9 * period + 10, first + 9 * period + 15);
      end
      "stall_long": begin
        // From before T(s + 3) to after T(s + 5), three words fall due
        add_stall(first + 3 * period - 160, first + 5 * period + 320);
      end
      "stall_late": begin
        // Low from 39 to 15 cycles before the end of heavy round s + 4, and
        // for three cycles 20 cycles before the end of round s + 8
        add_stall(first + 5 * period - 39, first + 5 * period - 15);
        add_stall(first + 9 * period - 20, first + 9 * period - 17);
      end
      "stall_words": begin
        longint held_due;
        int held_words;
        // A beat of round s + 3 is held from the cycle after its word, and
        // every later word due before the stall ends has to wait
        held_due = first + 3 * period;
        add_stall(held_due + 1, held_due + 6 * period + 200);
        held_words = int'((stall_to[0] - 1 - held_due) / period);
        words_lost_expected = (held_words > WordDepth) ? held_words - WordDepth : 0;
      end
      "stall_store": begin
        // Over T(s + 3) only, ending 30 cycles before T(s + 4)
        add_stall(first + 3 * period - 10, first + 4 * period - 30);
      end
      default: begin
      end
    endcase

    // Enable, or the used slots, change ten cycles after a release word, well
    // clear of every cut-off
    if (pause_on) begin
      wait (round_count == pause_first);
      while (now < due_of(pause_first - 1) + 10) begin
        @(posedge clk);
      end
      if (pause_unused) begin
        slots_used = '0;
      end else begin
        enable = 1'b0;
      end
      wait (round_count == pause_first + pause_rounds);
      while (now < due_of(pause_first + pause_rounds - 1) + 10) begin
        @(posedge clk);
      end
      foreach (slot_on[s]) begin
        slots_used[s] = slot_on[s];
      end
      enable = 1'b1;
    end

    // Run until two rounds after the last round with traffic are released
    end_round = start_round + gen_rounds + 2;
    wait (round_count == end_round);
    end_at = due_of(end_round) + 100;
    while (now < end_at) begin
      @(posedge clk);
    end
    repeat (4) @(posedge clk);

    // End of run checks
    tb_check(!pending, "a release word was still waiting at the end");
    tb_check(words_superseded == words_lost_expected, $sformatf(
             "%0d release words pushed out while waiting, %0d expected from the stall",
             words_superseded,
             words_lost_expected
             ));
    tb_check(
        counted[PCNT_WORD_DROP] == words_lost_expected, $sformatf(
        "WORD_DROP %0d, %0d expected from the stall", counted[PCNT_WORD_DROP], words_lost_expected
        ));
    tb_check(live_beats.size() == 0 || stall_allowed, $sformatf(
             "round %0d left %0d beats unsent", live_round, live_beats.size()));
    foreach (arrivals[key]) begin
      tb_check(!arrivals[key].late_expected, $sformatf(
               "no late beat for round %0d slot %0d", key / KSC_SLOTS, key % KSC_SLOTS));
    end
    tb_check(outstanding == 0, $sformatf("%0d credits never returned", outstanding));
    tb_check(int'(dut.u_store.free_count_o) == int'(Depth), $sformatf(
             "store free count %0d at the end, expected %0d", dut.u_store.free_count_o, Depth));
    tb_check(counted[PCNT_FAULT_CYCLES] == fault_cycles, $sformatf(
             "FAULT_CYCLES %0d, observed %0d", counted[PCNT_FAULT_CYCLES], fault_cycles));
    tb_check(counted[PCNT_LATE] == late_beats, $sformatf(
             "LATE %0d, observed %0d", counted[PCNT_LATE], late_beats));
    tb_check(counted[PCNT_ERASURES] == model_erasures, $sformatf(
             "ERASURES %0d, model %0d", counted[PCNT_ERASURES], model_erasures));
    tb_check(counted[PCNT_BUDGET] == model_budget, $sformatf(
             "BUDGET %0d, model %0d", counted[PCNT_BUDGET], model_budget));
    tb_check(counted[PCNT_DELIVERED] == groups_delivered, $sformatf(
             "DELIVERED %0d, observed %0d", counted[PCNT_DELIVERED], groups_delivered));
    tb_check(groups_delivered + counted[PCNT_STALL_DROPS] == model_groups, $sformatf(
             "%0d groups delivered and %0d dropped, model %0d DATA records",
             groups_delivered,
             counted[PCNT_STALL_DROPS],
             model_groups
             ));
    tb_check(scenario != "opening" || opening_cells == gen_rounds - 1, $sformatf(
             "%0d cells in a slot's opening cycle, %0d planned", opening_cells, gen_rounds - 1));
    tb_check(scenario != "reference" || (records_of(REC_REFERENCE
             ) == 2 * gen_rounds && late_beats == gen_rounds), $sformatf(
             "%0d REFERENCE records and %0d late beats, %0d rounds planned",
             records_of(
                 REC_REFERENCE
             ),
             late_beats,
             gen_rounds
             ));
    tb_check(stall_allowed || counted[PCNT_STALL_DROPS] == 0, $sformatf(
             "STALL_DROPS %0d without a stall", counted[PCNT_STALL_DROPS]));
    tb_check(!pause_on || words_exact == end_round - start_round + 1 - pause_rounds, $sformatf(
             "%0d release words at T(r), %0d rounds outside the pause", words_exact,
             end_round - start_round + 1 - pause_rounds));
    tb_check(!pause_on || resume_items > 0, $sformatf(
             "%0d items queued at the port in the cycle before the first word after the pause",
             resume_items));
    tb_check(!write_on || words_exact == end_round - start_round + 1, $sformatf(
             "%0d release words at T(r) across the ROUND write, %0d rounds",
             words_exact,
             end_round - start_round + 1
             ));

    $display("scenario %s: P %0d, L %0d, rounds %0d to %0d (16-bit %h to %h)", scenario, period,
             latency, start_round, end_round, 16'(start_round), 16'(end_round));
    if (write_on) begin
      $display("  ROUND write %0d during round %0d, numbers %0d to %0d after it", write_value,
               number_of[write_index], number_of[write_index+1], number_of[end_round]);
    end
    if (pause_on) begin
      $display("  pause by %s: rounds %0d to %0d, %0d strobes with no release word and no ROUND write",
               pause_unused ? "unused slots" : "CTRL.enable", pause_first,
               pause_first + pause_rounds - 1, pause_rounds + 1);
      $display("  first round after the pause %0d (index %h, last word's %h), %0d items queued before its word",
               pause_first + pause_rounds, 16'(pause_first + pause_rounds), 16'(pause_first - 1),
               resume_items);
    end
    $display("  cells sent %0d, most cells held %0d, credits outstanding at end %0d", cells_sent,
             int'(Depth) - min_free, outstanding);
    $display("  release words: %0d at T(r), %0d after a stall, %0d pushed out while waiting",
             words_exact, words_deferred, words_superseded);
    $display("  records: DATA %0d, DATA_RESET %0d, MISSING %0d, LATE %0d, OVERFLOW %0d, other %0d",
             records_of(REC_DATA), records_of(REC_DATA_RESET), records_of(REC_MISSING), records_of(
             REC_LATE), records_of(REC_OVERFLOW), model_erasures - records_of(REC_MISSING
             ) - records_of(REC_LATE) - records_of(REC_OVERFLOW));
    $display("  data beats %0d, groups delivered %0d, cut by a release word %0d", data_beats,
             groups_delivered, groups_cut);
    $display("  cells in their slot's opening cycle %0d, late beats %0d", opening_cells,
             late_beats);
    $display(
        "  counters: FAULT_CYCLES %0d STALL_DROPS %0d LATE %0d ERASURES %0d DELIVERED %0d BUDGET %0d WORD_DROP %0d",
        counted[PCNT_FAULT_CYCLES], counted[PCNT_STALL_DROPS], counted[PCNT_LATE],
        counted[PCNT_ERASURES], counted[PCNT_DELIVERED], counted[PCNT_BUDGET],
        counted[PCNT_WORD_DROP]);
    foreach (near_cases[c]) begin
      $display("  final drive_cell at cut-off %0d with %0d cells: %0d rounds", c / 100 - 2,
               c % 100, near_cases[c]);
    end
    tb_finish();
  end

  // Cycle watchdog
  initial begin
    wait (configured);
    repeat (watchdog_cycles) @(posedge clk);
    tb_error("time-out");
    tb_finish();
  end

endmodule
