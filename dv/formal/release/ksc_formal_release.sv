// Proof harness of one release unit behind the receive timebase: exactly one
// release word per round, in cycle T(r), with one record per used slot.
// Strobes, the round set, cells and the patch slots in use are free. The
// period P, the latency L and the slot masks are chosen in the first cycle
// within the specification's limits, strobes come at least P cycles apart,
// and the round counter is set only before the first round opens. The
// harness shapes the cells the way reconstruction and the crossbar send
// them, and the decoder accepts every beat. We keep our own cycle count, the
// round index and, per round slot, the round that the strobe opened and its
// T(r).
// With FREE_DUE set the timebase is left out: the harness hands the release
// unit its own cycle, round and strobe, and each new round a free due cycle
// under the rules that the timebase proof shows for the real one.
`include "ksc_assert.svh"

module ksc_formal_release
  import ksc_pkg::*;
  import ksc_rx_release_pkg::*;
#(
    // A fixed period and latency in cycles, or 0 to choose each freely
    // within the specification's limits
    parameter int unsigned PERIOD   = 0,
    parameter int unsigned LATENCY  = 0,
    parameter bit          FREE_DUE = 1'b0
) (
    input logic                                              clk_i,
    input logic                                              rst_ni,
    input logic                                              init_i,
    input logic      [    KSC_PERIOD_W-1:0]                  period_i,
    input logic      [   KSC_LATENCY_W-1:0]                  latency_i,
    input logic      [       KSC_SLOTS-1:0]                  slots_i,
    input logic                                              enable_i,
    input logic                                              round_strobe_i,
    input logic                                              round_set_valid_i,
    input logic      [     KSC_ROUND_W-1:0]                  round_set_i,
    input logic                                              cell_req_i,
    input ksc_cell_t                                         cell_i,
    input logic      [KSC_ROUND_SLOT_W-1:0]                  cell_age_i,
    input logic      [   KSC_LATENCY_W-1:0]                  lead_i,
    input logic      [ KSC_OPEN_ROUNDS-1:0][KSC_CYCLE_W-1:0] spare_due_i
);

  localparam int unsigned Rounds = KSC_OPEN_ROUNDS;
  localparam int unsigned RsW = KSC_ROUND_SLOT_W;

  ksc_formal_reset u_reset (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .init_i (init_i),
      .first_o()
  );

  // Configuration, fixed after the first cycle
  logic [KSC_PERIOD_W-1:0] period_free;
  logic [KSC_LATENCY_W-1:0] latency_free;
  logic [KSC_PERIOD_W-1:0] period;
  logic [KSC_LATENCY_W-1:0] latency;
  logic [KSC_SLOTS-1:0] slots;
  logic enable;

  ksc_formal_choice #(
      .WIDTH(KSC_PERIOD_W + KSC_LATENCY_W + KSC_SLOTS + 1)
  ) u_config (
      .clk_i  (clk_i),
      .take_i (init_i),
      .value_i({period_i, latency_i, slots_i, enable_i}),
      .value_o({period_free, latency_free, slots, enable})
  );

  if (PERIOD != 0) begin : gen_fixed_period
    assign period = KSC_PERIOD_W'(PERIOD);
  end else begin : gen_free_period
    assign period = period_free;
  end

  if (LATENCY != 0) begin : gen_fixed_latency
    assign latency = KSC_LATENCY_W'(LATENCY);
  end else begin : gen_free_latency
    assign latency = latency_free;
  end

  ksc_rx_version_t version;

  // The round bookkeeping keys its slots by round number and the release unit
  // by round index, so the set clears the low bits of the number. The first
  // round's number is then a multiple of four, and the index, counted from 0
  // at the first strobe as the timebase counts it, shares its low bits.
  logic [KSC_ROUND_W-1:0] round_set;
  logic [KSC_ROUND_W-1:0] index_q;

  assign round_set = {round_set_i[KSC_ROUND_W-1:RsW], RsW'(0)};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      index_q <= '1;
    end else if (round_strobe_i) begin
      index_q <= index_q + 1'b1;
    end
  end

  // Timebase and release unit
  logic [KSC_CYCLE_W-1:0] cycle;
  logic [KSC_ROUND_W-1:0] round;
  logic round_valid;
  logic set_pending;
  logic strobe;
  logic [Rounds-1:0][KSC_CYCLE_W-1:0] ts;
  logic [Rounds-1:0][KSC_CYCLE_W-1:0] due;
  logic [Rounds-1:0] slot_valid;

  // Timebase state as the invariants see it
  logic [KSC_CYCLE_W-1:0] base_cycle_q;
  logic [KSC_ROUND_W-1:0] base_round_q;
  logic [KSC_ROUND_W-1:0] base_index_q;
  logic base_set_pending_q;
  logic [KSC_ROUND_W-1:0] base_set_round_q;
  logic base_round_valid_q;
  logic base_strobe_q;
  logic [Rounds-1:0] base_filled_q;
  logic [Rounds-1:0] base_slot_valid_q;
  logic [Rounds-1:0][KSC_CYCLE_W-1:0] base_ts_q;
  logic [Rounds-1:0][KSC_CYCLE_W-1:0] base_due_q;
  logic [Rounds-1:0][KSC_ROUND_W-1:0] base_slot_round_q;

  // Our own cycle count and round numbers, and per round slot the round,
  // its T(r), whether T(r) is still ahead, and whether its word is still owed
  logic [KSC_CYCLE_W-1:0] cycle_q;
  logic [KSC_ROUND_W-1:0] round_q;
  logic set_pending_q;
  logic [KSC_ROUND_W-1:0] set_round_q;
  logic [KSC_PERIOD_W:0] since_strobe_q;
  logic strobed_q;
  logic strobe_q;
  logic [Rounds-1:0] filled_q;
  logic [Rounds-1:0] waiting_q;
  logic [Rounds-1:0] owed_q;
  logic [Rounds-1:0][KSC_CYCLE_W-1:0] release_q;
  logic [Rounds-1:0] open_here;
  // The bookkeeping the properties read: with fixed P and L our absolute due
  // cycles, with free due cycles the cycles until due (see below)
  logic [Rounds-1:0] waiting;
  logic [Rounds-1:0] owed;
  logic [Rounds-1:0] due_now;
  logic [Rounds-1:0][KSC_ROUND_W-1:0] owed_round_q;
  logic [Rounds-1:0] due_apart;
  logic [Rounds-1:0] slot_free;
  logic [KSC_LATENCY_W-1:0] lead;
  logic [Rounds-1:0][KSC_LATENCY_W-1:0] rem;

  // Ages, P and L of an owing slot stay below 2^15, so sums fit in 16 bits
  localparam int unsigned WideW = 16;

  logic [Rounds-1:0][WideW-1:0] age_wide;
  logic [Rounds-1:0] behind_ok;

  assign lead = FREE_DUE ? lead_i : latency;

  ksc_formal_rounds #(
      .PERIOD_FREE (PERIOD == 0),
      .LATENCY_FREE(LATENCY == 0)
  ) u_rounds (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .round_strobe_i   (round_strobe_i),
      .round_set_valid_i(round_set_valid_i),
      .round_set_i      (round_set),
      .period_i         (period),
      .latency_i        (latency),
      .lead_i           (lead),
      .owe_i            (enable && (slots != '0)),
      .age_wide_i       (age_wide),
      .version_o        (version),
      .cycle_q_o        (cycle_q),
      .round_q_o        (round_q),
      .set_pending_q_o  (set_pending_q),
      .set_round_q_o    (set_round_q),
      .since_strobe_q_o (since_strobe_q),
      .strobed_q_o      (strobed_q),
      .strobe_q_o       (strobe_q),
      .set_allowed_o    (),
      .open_here_o      (open_here),
      .filled_q_o       (filled_q),
      .waiting_q_o      (waiting_q),
      .owed_q_o         (owed_q),
      .release_q_o      (release_q),
      .slot_round_q_o   (owed_round_q),
      .due_apart_o      (due_apart),
      .slot_free_o      (slot_free),
      .slot_behind_o    (behind_ok)
  );

  if (!FREE_DUE) begin : gen_timebase

    ksc_rx_timebase u_timebase (
        .clk_i              (clk_i),
        .rst_ni             (rst_ni),
        .round_strobe_i     (round_strobe_i),
        .round_set_valid_i  (round_set_valid_i),
        .round_set_i        (round_set),
        .version_i          (version),
        .cycle_o            (cycle),
        .round_o            (round),
        .round_valid_o      (round_valid),
        .round_set_pending_o(set_pending),
        .strobe_o           (strobe),
        .ts_o               (ts),
        .due_o              (due),
        .slot_valid_o       (slot_valid)
    );

    assign base_cycle_q = u_timebase.cycle_q;
    assign base_round_q = u_timebase.round_q;
    assign base_index_q = u_timebase.index_q;
    assign base_set_pending_q = u_timebase.set_pending_q;
    assign base_set_round_q = u_timebase.set_round_q;
    assign base_round_valid_q = u_timebase.round_valid_q;
    assign base_strobe_q = u_timebase.strobe_q;
    assign base_filled_q = u_timebase.filled_q;
    assign base_slot_valid_q = u_timebase.slot_valid_q;
    assign base_ts_q = u_timebase.ts_q;
    assign base_due_q = u_timebase.due_q;
    assign base_slot_round_q = u_timebase.slot_round_q;

    // Our absolute due cycles
    assign waiting = waiting_q;
    assign owed = owed_q;
    for (genvar s = 0; s < Rounds; s++) begin : gen_due_now
      assign due_now[s] = (release_q[s] == cycle_q);
    end
    assign rem = '0;

  end else begin : gen_free_due

    // Our own counters stand in for the timebase. Each round slot keeps the
    // cycles until its due cycle instead of the due cycle itself: rem_q is
    // loaded with lead - 1 by the strobe that opens the slot and counts down
    // to 0 in cycle T(r). So no rule of the proof does arithmetic over the
    // free-running cycle count, except the due cycle handed to the release
    // unit, cycle + rem. A slot whose T(r) has passed, or that was never
    // loaded, shows any due cycle.
    logic [Rounds-1:0][KSC_LATENCY_W-1:0] rem_q;
    logic [Rounds-1:0] rem_wait_q;
    logic [Rounds-1:0] rem_owe_q;

    for (genvar s = 0; s < Rounds; s++) begin : gen_rem
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          rem_q[s] <= '0;
          rem_wait_q[s] <= 1'b0;
          rem_owe_q[s] <= 1'b0;
        end else if (open_here[s]) begin
          rem_q[s] <= lead - 1'b1;
          rem_wait_q[s] <= 1'b1;
          rem_owe_q[s] <= enable && (slots != '0);
        end else if (rem_wait_q[s]) begin
          if (rem_q[s] == '0) begin
            rem_wait_q[s] <= 1'b0;
            rem_owe_q[s] <= 1'b0;
          end else begin
            rem_q[s] <= rem_q[s] - 1'b1;
          end
        end
      end

      assign due[s] = rem_wait_q[s] ? (cycle_q + KSC_CYCLE_W'(rem_q[s])) : spare_due_i[s];
      assign due_now[s] = rem_wait_q[s] && (rem_q[s] == '0);
    end

    assign waiting = rem_wait_q;
    assign owed = rem_owe_q;
    assign rem = rem_q;

    assign cycle = cycle_q;
    assign round = round_q;
    assign round_valid = strobed_q;
    assign set_pending = set_pending_q;
    assign strobe = strobe_q;
    assign ts = '0;
    assign slot_valid = filled_q;

    assign base_cycle_q = cycle_q;
    assign base_round_q = round_q;
    assign base_index_q = index_q;
    assign base_set_pending_q = set_pending_q;
    assign base_set_round_q = set_round_q;
    assign base_round_valid_q = strobed_q;
    assign base_strobe_q = strobe_q;
    assign base_filled_q = filled_q;
    assign base_slot_valid_q = filled_q;
    assign base_ts_q = '0;
    assign base_due_q = due;
    assign base_slot_round_q = owed_round_q;

  end

  // ---------------------------------------------------------------------------
  // Cells as the crossbar delivers them
  // ---------------------------------------------------------------------------

  localparam int unsigned ListW = KSC_RELEASE_LIST_W;
  localparam logic [KSC_RELEASE_CREDIT_W-1:0] FullCredit = KSC_RELEASE_CREDIT_W'(KSC_RELEASE_DEPTH);
  localparam int unsigned StatusLsb = KSC_WORD_W - 4;
  localparam int unsigned RecordsLsb = 40;

  logic [KSC_RELEASE_CREDIT_W-1:0] credit_return;
  logic [KSC_RELEASE_CREDIT_W-1:0] credit_q;
  logic [KSC_RELEASE_LISTS-1:0] closed_q;
  logic [KSC_RELEASE_LISTS-1:0][KSC_RELEASE_CELLS_W-1:0] stored_q;
  logic [Rounds-1:0] opened_q;
  ksc_cell_t port_cell;
  logic cell_valid;
  logic [ListW-1:0] cell_list;
  logic [3:0] cell_status;
  logic [2:0] cell_records;
  logic [KSC_COUNT_W-1:0] cell_count;
  logic cell_opens;

  // A patch round is a run of full defect cells closed by a last defect cell
  // or a final cell, whose count matches the records sent. Cells go only to
  // opened rounds, the current one and the two before it, and a patch round
  // takes no cell after its last one. Bitmap cells are not sent.
  always_comb begin
    port_cell = cell_i;
    if (cell_i.tag.kind == CELL_FINAL) begin
      port_cell.tag.last = 1'b1;
    end else begin
      port_cell.tag.kind = CELL_DEFECT;
    end
    port_cell.tag.round_slot = index_q[KSC_ROUND_SLOT_W-1:0] -
        ((cell_age_i == 2'd3) ? 2'd2 : cell_age_i);
    cell_status = cell_i.data[StatusLsb+:4];
    if ((cell_status == 4'(REC_UNUSED)) || (cell_status > 4'(REC_REFERENCE))) begin
      cell_status = 4'(REC_MISSING);
    end
    cell_records = cell_i.data[RecordsLsb+:3];
    if (!port_cell.tag.last || (cell_records == 3'd0) || (cell_records > 3'd4)) begin
      cell_records = 3'd4;
    end
    cell_count = KSC_COUNT_W'(stored_q[cell_list]) << 2;
    if (port_cell.tag.kind == CELL_DEFECT) begin
      cell_count = cell_count + KSC_COUNT_W'(cell_records);
      port_cell.data[RecordsLsb+:3] = cell_records;
    end
    port_cell.data[StatusLsb+:4] = cell_status;
    port_cell.data[StatusLsb-KSC_COUNT_W+:KSC_COUNT_W] = cell_count;
  end

  assign cell_list = {port_cell.tag.round_slot, cell_i.tag.slot};
  // A round's first cell comes at least one cycle after the strobe that opens
  // it, as reconstruction and the crossbar take cycles of their own. In the
  // strobe cycle the slot still shows the cut-off of its previous round.
  assign cell_opens = strobe && (port_cell.tag.round_slot == index_q[KSC_ROUND_SLOT_W-1:0]);
  assign cell_valid = cell_req_i && (credit_q != '0) && opened_q[port_cell.tag.round_slot] &&
      !closed_q[cell_list] && !cell_opens;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= FullCredit;
      closed_q <= '0;
      stored_q <= '0;
      opened_q <= '0;
    end else begin
      credit_q <= credit_q + credit_return - KSC_RELEASE_CREDIT_W'(cell_valid);
      if (strobe) begin
        opened_q[index_q[KSC_ROUND_SLOT_W-1:0]] <= 1'b1;
        closed_q[index_q[KSC_ROUND_SLOT_W-1:0]*KSC_SLOTS+:KSC_SLOTS] <= '0;
        stored_q[index_q[KSC_ROUND_SLOT_W-1:0]*KSC_SLOTS+:KSC_SLOTS] <= '0;
      end
      if (cell_valid) begin
        closed_q[cell_list] <= port_cell.tag.last;
        if (port_cell.tag.kind == CELL_DEFECT) begin
          stored_q[cell_list] <= stored_q[cell_list] + 1'b1;
        end
      end
    end
  end

  logic tvalid;
  logic [KSC_WORD_W-1:0] tdata;
  ksc_port_user_t tuser;
  logic tlast;
  logic [KSC_PORT_COUNTERS-1:0] count;
  logic fault;

  ksc_rx_release #(
      .PORT(0)
  ) u_release (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cell_valid_i   (cell_valid),
      .cell_i         (port_cell),
      .cycle_i        (cycle),
      .round_i        (round),
      .round_index_i  (index_q),
      .strobe_i       (strobe),
      .due_i          (due),
      .slot_valid_i   (slot_valid),
      .version_i      (version),
      .slots_old_i    (slots),
      .slots_new_i    (slots),
      .enable_i       (enable),
      .credit_return_o(credit_return),
      .m_axis_tvalid_o(tvalid),
      .m_axis_tready_i(1'b1),
      .m_axis_tdata_o (tdata),
      .m_axis_tuser_o (tuser),
      .m_axis_tlast_o (tlast),
      .count_o        (count),
      .fault_o        (fault)
  );

  // ---------------------------------------------------------------------------
  // Expected release words
  // ---------------------------------------------------------------------------

  logic word_beat;
  logic [RsW-1:0] word_slot;
  logic [Rounds-1:0] missed;
  logic word_expected;
  logic records_match;

  assign word_beat = tvalid && (tuser.kind == BEAT_RELEASE);
  assign word_slot = tuser.round[RsW-1:0];
  assign word_expected = owed[word_slot] && due_now[word_slot] &&
      (owed_round_q[word_slot] == tuser.round);

  for (genvar s = 0; s < Rounds; s++) begin : gen_owed
    assign missed[s] = owed[s] && due_now[s] &&
        !(word_beat && (word_slot == RsW'(s)));
  end

  // One record per used slot, and none for the others
  always_comb begin
    records_match = 1'b1;
    for (int unsigned k = 0; k < KSC_SLOTS; k++) begin
      if ((tdata[4*k+:4] == 4'(REC_UNUSED)) == slots[k]) begin
        records_match = 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Invariants for the induction
  // ---------------------------------------------------------------------------

  // The induction needs the state of the timebase, the event and walk logic
  // of the scheduler, the table and the port tied to our own bookkeeping, so
  // these lines read the units' registers by hierarchical name. Each slot
  // that owes a word runs through a fixed sequence of phases set by its age,
  // the cycles since the strobe that opened it: cut-off at L - 32, the walk
  // of its 16 slots right after, the word event at L - 1 and the word at L.
  // Owing slots are at least a cut-off apart in age, so walks never meet,
  // and one that is k rounds behind is at least k periods older than the
  // last strobe, so it is done before its slot is reused.
  localparam int unsigned CutAge = KSC_LATENCY_MIN / 2;
  // With free due cycles there is no common L. A slot's age is then counted
  // back from its due cycle as if L were 2^14, which leaves every rule below
  // that compares an age with L unchanged. A lead is at most 3 P_max, below
  // that value.
  localparam logic [WideW-1:0] FreeLatency = WideW'(1 << 14);

  logic proceeds;
  logic [Rounds-1:0] opening;
  logic [Rounds-1:0][KSC_CYCLE_W-1:0] age;
  logic [Rounds-1:0][KSC_CYCLE_W-1:0] remaining;
  logic [Rounds-1:0] fresh;
  logic [Rounds-1:0] fresh_lead;
  logic [WideW-1:0] latency_wide;

  assign proceeds = enable && (slots != '0);
  assign latency_wide = FREE_DUE ? FreeLatency : WideW'(latency);

  // Global state
  logic index_matches;
  logic timebase_matches;
  logic port_idle;
  logic idle_without_slots;
  logic walk_in_step;
  logic walk_owed;
  logic stage_records;
  logic table_status;

  assign index_matches = (index_q[RsW-1:0] == round_q[RsW-1:0]) && (set_round_q[RsW-1:0] == '0) &&
      (strobed_q || (index_q[RsW-1:0] == '1)) && (!strobed_q || !set_pending_q);
  assign timebase_matches = (cycle_q == base_cycle_q) && (round_q == base_round_q) &&
      (index_q == base_index_q) &&
      (set_pending_q == base_set_pending_q) && (set_round_q == base_set_round_q) &&
      (strobed_q == base_round_valid_q) && (!strobed_q || !set_pending_q) &&
      (base_strobe_q == (since_strobe_q == (KSC_PERIOD_W + 1)'(1))) &&
      (since_strobe_q != '0) && (strobed_q || ((since_strobe_q == '1) &&
      (base_filled_q == '0) && (owed == '0))) &&
      (base_slot_valid_q == base_filled_q);
  assign port_idle = (u_release.u_port.word_count_q == '0) && !u_release.u_sched.stalled_q &&
      !u_release.u_sched.stall_cut_q;
  assign idle_without_slots = proceeds || ((owed == '0) && (u_release.u_sched.has_word_q == '0) &&
      !u_release.u_sched.walk_active_q && !u_release.u_sched.stage_a_valid_q);
  assign walk_owed = (!u_release.u_sched.walk_active_q || owed[u_release.u_sched.walk_rs_q]) &&
      (!u_release.u_sched.stage_a_valid_q || owed[u_release.u_sched.stage_a_rs_q]);
  assign walk_in_step = (!u_release.u_sched.walk_active_q ||
      ((u_release.u_sched.walk_used_q == slots) && ((u_release.u_sched.walk_slot_q == '0) ||
      (u_release.u_sched.stage_a_valid_q &&
      (u_release.u_sched.stage_a_rs_q == u_release.u_sched.walk_rs_q) &&
      (u_release.u_sched.stage_a_slot_q == u_release.u_sched.walk_slot_q - 1'b1))))) &&
      (!u_release.u_sched.stage_a_valid_q || (u_release.u_sched.stage_a_slot_q == '1) ||
      (u_release.u_sched.walk_active_q &&
      (u_release.u_sched.walk_rs_q == u_release.u_sched.stage_a_rs_q) &&
      (u_release.u_sched.walk_slot_q == u_release.u_sched.stage_a_slot_q + 1'b1)));

  // Records of the walk so far match the slot mask
  always_comb begin
    stage_records = 1'b1;
    if (u_release.u_sched.stage_a_valid_q) begin
      if ((u_release.u_sched.stage_a_record_q == REC_UNUSED) ==
          slots[u_release.u_sched.stage_a_slot_q]) begin
        stage_records = 1'b0;
      end
      if (u_release.u_sched.stage_a_data_q && !slots[u_release.u_sched.stage_a_slot_q]) begin
        stage_records = 1'b0;
      end
      for (int unsigned k = 0; k < KSC_SLOTS; k++) begin
        if ((k < 32'(u_release.u_sched.stage_a_slot_q)) &&
            ((u_release.u_sched.word_q[u_release.u_sched.stage_a_rs_q][k] == REC_UNUSED) ==
            slots[k])) begin
          stage_records = 1'b0;
        end
      end
    end
  end

  // Every final status in the table is a real record
  always_comb begin
    table_status = !u_release.u_table.cell_valid_q || (u_release.u_table.info.status != REC_UNUSED);
    for (int unsigned l = 0; l < KSC_RELEASE_LISTS; l++) begin
      if (u_release.u_table.entry_q[l].final_seen &&
          (u_release.u_table.entry_q[l].status == REC_UNUSED)) begin
        table_status = 1'b0;
      end
    end
  end

  // Per round slot
  logic [Rounds-1:0] slot_owed_matches;
  logic [Rounds-1:0] slot_behind;
  logic [Rounds-1:0] slot_opening;
  logic [Rounds-1:0] slot_phase;
  logic [Rounds-1:0] slot_walk;
  logic [Rounds-1:0] slot_retired;
  logic [Rounds-1:0] slot_word_ready;

  for (genvar s = 0; s < Rounds; s++) begin : gen_invariant
    logic [KSC_CYCLE_W-1:0] due_cycle;
    logic in_walk;
    logic in_stage_a;
    logic walk_here;
    logic stage_a_here;

    assign opening[s] = u_release.u_sched.opening[s];
    assign due_cycle = base_due_q[s];
    assign walk_here = u_release.u_sched.walk_active_q && (u_release.u_sched.walk_rs_q == RsW'(s));
    assign stage_a_here = u_release.u_sched.stage_a_valid_q &&
        (u_release.u_sched.stage_a_rs_q == RsW'(s));

    if (!FREE_DUE) begin : gen_age_rules

      // Each owing slot by its age, the cycles since its strobe
      assign age[s] = cycle_q - base_ts_q[s];
      assign remaining[s] = release_q[s] - cycle_q;
      assign fresh[s] = (age[s] == 1);
      assign age_wide[s] = (age[s] > KSC_CYCLE_W'({WideW{1'b1}})) ? '1 : WideW'(age[s]);
      assign fresh_lead[s] = 1'b1;

      assign slot_owed_matches[s] = !owed_q[s] ||
          (proceeds && strobed_q && base_filled_q[s] && (release_q[s] == due_cycle) &&
          (due_cycle == base_ts_q[s] + KSC_CYCLE_W'(latency)) &&
          (owed_round_q[s] == base_slot_round_q[s]) && (owed_round_q[s][RsW-1:0] == RsW'(s)) &&
          (age_wide[s] >= 1) && (age_wide[s] <= latency_wide));

      assign slot_behind[s] = !owed_q[s] || behind_ok[s];

      assign in_walk = (age_wide[s] + WideW'(CutAge) >= latency_wide + 1) &&
          (age_wide[s] + 16 <= latency_wide);
      assign in_stage_a = (age_wide[s] + WideW'(CutAge) >= latency_wide + 2) &&
          (age_wide[s] + 15 <= latency_wide);

      assign slot_phase[s] = !(owed_q[s] && !fresh[s]) || (u_release.u_sched.armed_q[s] &&
          (u_release.u_sched.cut_target_q[s] == due_cycle - KSC_CYCLE_W'(CutAge + 1)) &&
          (u_release.u_sched.word_target_q[s] == due_cycle - KSC_CYCLE_W'(2)) &&
          (u_release.u_sched.cut_now_q[s] == (age_wide[s] + WideW'(CutAge) == latency_wide)) &&
          (u_release.u_sched.cut_done_q[s] == (age_wide[s] + WideW'(CutAge) > latency_wide)) &&
          (u_release.u_sched.word_now_q[s] == (age_wide[s] + 1 == latency_wide)) &&
          (u_release.u_sched.word_done_q[s] == (age_wide[s] == latency_wide)) &&
          !u_release.u_sched.cut_pending_q[s] &&
          (u_release.u_sched.has_word_q[s] == (age_wide[s] + 14 >= latency_wide)) &&
          (u_release.u_table.round_q[s] == owed_round_q[s]));

      assign slot_walk[s] = !(owed_q[s] && !fresh[s]) || ((walk_here == in_walk) &&
          (!in_walk || (age_wide[s] + WideW'(CutAge) ==
          latency_wide + 1 + WideW'(u_release.u_sched.walk_slot_q))) &&
          (stage_a_here == in_stage_a) && (!in_stage_a || (age_wide[s] + WideW'(CutAge) ==
          latency_wide + 2 + WideW'(u_release.u_sched.stage_a_slot_q))));

    end else begin : gen_rem_rules

      // Each owing slot by its cycles until due, r = rem: the table above
      // read from T(r) backwards. Cut-off at r = 32, walk for r = 31 down to
      // 16, stage A one cycle behind it, word complete from r = 14, word
      // event at r = 1 and the word at r = 0. Only the targets that the
      // scheduler holds as cycle numbers are tied to the cycle count.
      logic [KSC_LATENCY_W-1:0] r;

      assign r = rem[s];
      assign age[s] = '0;
      assign remaining[s] = KSC_CYCLE_W'(r);
      assign age_wide[s] = '0;
      assign fresh[s] = strobe_q && (round_q[RsW-1:0] == RsW'(s));

      // In the cycle the release unit sees the strobe, the slot holds its
      // lead less one, the new round, and a lead within range
      assign fresh_lead[s] = !waiting[s] || !fresh[s] || ((owed_round_q[s] == round_q) &&
          (r >= KSC_LATENCY_W'(KSC_LATENCY_MIN - 1)) &&
          (r < KSC_LATENCY_W'(3 * KSC_PERIOD_MAX)));

      assign slot_owed_matches[s] = (!proceeds || (owed[s] == waiting[s])) &&
          (!waiting[s] || filled_q[s]) && fresh_lead[s] &&
          (!owed[s] || (proceeds && strobed_q && (owed_round_q[s][RsW-1:0] == RsW'(s))));

      assign slot_behind[s] = 1'b1;

      assign in_walk = (r <= KSC_LATENCY_W'(31)) && (r >= KSC_LATENCY_W'(16));
      assign in_stage_a = (r <= KSC_LATENCY_W'(30)) && (r >= KSC_LATENCY_W'(15));

      assign slot_phase[s] = !(owed[s] && !fresh[s]) || (u_release.u_sched.armed_q[s] &&
          (u_release.u_sched.cut_target_q[s] == due_cycle - KSC_CYCLE_W'(CutAge + 1)) &&
          (u_release.u_sched.word_target_q[s] == due_cycle - KSC_CYCLE_W'(2)) &&
          (u_release.u_sched.cut_now_q[s] == (r == KSC_LATENCY_W'(CutAge))) &&
          (u_release.u_sched.cut_done_q[s] == (r < KSC_LATENCY_W'(CutAge))) &&
          (u_release.u_sched.word_now_q[s] == (r == KSC_LATENCY_W'(1))) &&
          (u_release.u_sched.word_done_q[s] == (r == '0)) &&
          !u_release.u_sched.cut_pending_q[s] &&
          (u_release.u_sched.has_word_q[s] == (r <= KSC_LATENCY_W'(14))) &&
          (u_release.u_table.round_q[s] == owed_round_q[s]));

      assign slot_walk[s] = !(owed[s] && !fresh[s]) || ((walk_here == in_walk) &&
          (!in_walk || (KSC_LATENCY_W'(u_release.u_sched.walk_slot_q) == KSC_LATENCY_W'(31) - r)) &&
          (stage_a_here == in_stage_a) &&
          (!in_stage_a || (KSC_LATENCY_W'(u_release.u_sched.stage_a_slot_q) ==
          KSC_LATENCY_W'(30) - r)));

    end

    assign slot_opening[s] = !proceeds || ((opening[s] == (owed[s] && fresh[s])) &&
        (!opening[s] || (!u_release.u_sched.cut_now_q[s] && !u_release.u_sched.word_now_q[s] &&
        !u_release.u_sched.cut_pending_q[s] && !walk_here && !stage_a_here)));

    assign slot_retired[s] = !proceeds || owed[s] || (!u_release.u_sched.cut_now_q[s] &&
        !u_release.u_sched.word_now_q[s] && !u_release.u_sched.cut_pending_q[s] && !walk_here &&
        !stage_a_here && (!u_release.u_sched.armed_q[s] ||
        (u_release.u_sched.cut_done_q[s] && u_release.u_sched.word_done_q[s])) &&
        (base_filled_q[s] || !u_release.u_sched.armed_q[s]));

    // A finished walk leaves a whole word
    always_comb begin
      slot_word_ready[s] = 1'b1;
      for (int unsigned k = 0; k < KSC_SLOTS; k++) begin
        if (u_release.u_sched.has_word_q[s] &&
            ((u_release.u_sched.word_q[s][k] == REC_UNUSED) == slots[k])) begin
          slot_word_ready[s] = 1'b0;
        end
      end
    end
  end

  // Owing slots are further apart in age (or in cycles until due) than a
  // walk takes
  logic slots_apart;

  always_comb begin
    slots_apart = 1'b1;
    for (int unsigned a = 0; a < Rounds; a++) begin
      for (int unsigned b = a + 1; b < Rounds; b++) begin
        if (FREE_DUE) begin
          if (owed[a] && owed[b] &&
              ({1'b0, rem[a]} < {1'b0, rem[b]} + (KSC_LATENCY_W + 1)'(CutAge)) &&
              ({1'b0, rem[b]} < {1'b0, rem[a]} + (KSC_LATENCY_W + 1)'(CutAge))) begin
            slots_apart = 1'b0;
          end
        end else if (owed_q[a] && owed_q[b] && (age_wide[a] < age_wide[b] + WideW'(CutAge)) &&
            (age_wide[b] < age_wide[a] + WideW'(CutAge))) begin
          slots_apart = 1'b0;
        end
      end
    end
  end

  // A free lead ranges from L_min to 3 P_max
  logic lead_in_range;

  assign lead_in_range = (lead >= KSC_LATENCY_W'(KSC_LATENCY_MIN)) &&
      ({1'b0, lead} <= (KSC_LATENCY_W + 1)'(3 * KSC_PERIOD_MAX));

  // DueApart and SlotFree in cycles until due: at a strobe the new T lies
  // lead cycles ahead and a waiting slot's T rem cycles ahead, so the new T
  // is at least a cut-off after every T still ahead when the lead exceeds
  // each such rem by 32 or more, and the slot the strobe opens is not waiting
  logic [Rounds-1:0] rem_apart;
  logic [Rounds-1:0] rem_free;

  for (genvar s = 0; s < Rounds; s++) begin : gen_rem_due
    assign rem_apart[s] = !waiting[s] ||
        ({1'b0, lead} >= {1'b0, rem[s]} + (KSC_LATENCY_W + 1)'(KSC_CUTOFF_CYCLES));
    assign rem_free[s] = !open_here[s] || !waiting[s];
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  logic word_when_due;
  logic word_only_when_due;
  logic word_records;

  assign word_when_due = (missed == '0);
  assign word_only_when_due = !word_beat || word_expected;
  assign word_records = !word_beat || records_match;

`ifdef FORMAL
  // With free due cycles, the timebase's rules of due cycles
  always_comb begin
    if (FREE_DUE && round_strobe_i) begin
      assume (lead_in_range);
      assume (&rem_apart);
      assume (&rem_free);
    end
  end

  WordWhenDue :
  assert property (@(posedge clk_i) !rst_ni || word_when_due);
  WordOnlyWhenDue :
  assert property (@(posedge clk_i) !rst_ni || word_only_when_due);
  WordRecords :
  assert property (@(posedge clk_i) !rst_ni || word_records);

  // Invariants
  IndexMatches :
  assert property (@(posedge clk_i) !rst_ni || index_matches);
  TimebaseMatches :
  assert property (@(posedge clk_i) !rst_ni || timebase_matches);
  PortIdle :
  assert property (@(posedge clk_i) !rst_ni || port_idle);
  IdleWithoutSlots :
  assert property (@(posedge clk_i) !rst_ni || idle_without_slots);
  WalkOwed :
  assert property (@(posedge clk_i) !rst_ni || walk_owed);
  WalkInStep :
  assert property (@(posedge clk_i) !rst_ni || walk_in_step);
  StageRecords :
  assert property (@(posedge clk_i) !rst_ni || stage_records);
  TableStatus :
  assert property (@(posedge clk_i) !rst_ni || table_status);
  SlotOwedMatches :
  assert property (@(posedge clk_i) !rst_ni || (&slot_owed_matches));
  SlotBehind :
  assert property (@(posedge clk_i) !rst_ni || (&slot_behind));
  SlotOpening :
  assert property (@(posedge clk_i) !rst_ni || (&slot_opening));
  SlotPhase :
  assert property (@(posedge clk_i) !rst_ni || (&slot_phase));
  SlotWalk :
  assert property (@(posedge clk_i) !rst_ni || (&slot_walk));
  SlotRetired :
  assert property (@(posedge clk_i) !rst_ni || (&slot_retired));
  SlotWordReady :
  assert property (@(posedge clk_i) !rst_ni || (&slot_word_ready));
  SlotsApart :
  assert property (@(posedge clk_i) !rst_ni || slots_apart);
`else
  `KSC_ASSERT(WordWhenDue, word_when_due)
  `KSC_ASSERT(WordOnlyWhenDue, word_beat |-> word_expected)
  `KSC_ASSERT(WordRecords, word_beat |-> records_match)
  `KSC_ASSERT(IndexMatches, index_matches)
  `KSC_ASSERT(TimebaseMatches, timebase_matches)
  `KSC_ASSERT(PortIdle, port_idle)
  `KSC_ASSERT(IdleWithoutSlots, idle_without_slots)
  `KSC_ASSERT(WalkOwed, walk_owed)
  `KSC_ASSERT(WalkInStep, walk_in_step)
  `KSC_ASSERT(StageRecords, stage_records)
  `KSC_ASSERT(TableStatus, table_status)
  `KSC_ASSERT(SlotOwedMatches, &slot_owed_matches)
  `KSC_ASSERT(SlotBehind, &slot_behind)
  `KSC_ASSERT(SlotOpening, &slot_opening)
  `KSC_ASSERT(SlotPhase, &slot_phase)
  `KSC_ASSERT(SlotWalk, &slot_walk)
  `KSC_ASSERT(SlotRetired, &slot_retired)
  `KSC_ASSERT(SlotWordReady, &slot_word_ready)
  `KSC_ASSERT(SlotsApart, slots_apart)
  `KSC_ASSERT(DueApart, &due_apart)
  `KSC_ASSERT(SlotFree, &slot_free)
  if (FREE_DUE) begin : gen_free_due_rules
    // The same rules in cycles until due, which the proof with free due
    // cycles assumes, and a lead within range
    `KSC_ASSUME(LeadInRange, round_strobe_i |-> lead_in_range)
    `KSC_ASSUME(RemApart, round_strobe_i |-> (&rem_apart))
    `KSC_ASSUME(RemFree, round_strobe_i |-> (&rem_free))
  end
  `KSC_COVER(WordSent, word_beat)
`endif

endmodule
