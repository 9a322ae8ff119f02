// Release timing and scheduling for one port. At each round's cut-off we walk
// its 16 slots, one per cycle, to fix the release records and the beat
// budget; at T(r) - 1 the word goes to the port, and the DATA slots are then
// read out of the cell store in slot order. A round stays live until the
// next release word falls due or P cycles have passed, and what it has not
// sent by then is dropped and its lists freed, one list per cycle. If the
// decoder stalls while the round is live, its unsent lists are dropped from
// 40 cycles before the window ends, so they are free before the slot reopens.
// Round slots, ages and the order of open rounds follow the round index, and
// the round number is used only in the beats and for the version pick.
`include "ksc_assert.svh"

module ksc_rx_release_sched
  import ksc_pkg::*;
  import ksc_rx_release_pkg::*;
#(
    parameter  int unsigned ITEM_DEPTH = 8,
    localparam int unsigned ItemCountW = $clog2(ITEM_DEPTH + 1)
) (
    input  logic                                                         clk_i,
    input  logic                                                         rst_ni,
    input  logic               [       KSC_CYCLE_W-1:0]                  cycle_i,
    input  logic                                                         strobe_i,
    input  logic               [       KSC_ROUND_W-1:0]                  round_index_i,
    input  logic               [   KSC_OPEN_ROUNDS-1:0][KSC_CYCLE_W-1:0] due_i,
    input  logic               [   KSC_OPEN_ROUNDS-1:0]                  slot_valid_i,
    input  ksc_rx_version_t                                              version_i,
    input  logic               [         KSC_SLOTS-1:0]                  slots_old_i,
    input  logic               [         KSC_SLOTS-1:0]                  slots_new_i,
    input  logic                                                         enable_i,
    input  logic               [   KSC_OPEN_ROUNDS-1:0][KSC_ROUND_W-1:0] slot_round_i,
    input  logic               [   KSC_OPEN_ROUNDS-1:0][KSC_ROUND_W-1:0] slot_index_i,
    input  ksc_release_entry_t [ KSC_RELEASE_LISTS-1:0]                  entry_i,
    input  logic               [ KSC_RELEASE_LISTS-1:0]                  list_empty_i,
    output logic               [   KSC_OPEN_ROUNDS-1:0]                  closed_o,
    output logic                                                         deq_valid_o,
    output logic               [KSC_RELEASE_LIST_W-1:0]                  deq_list_o,
    input  logic                                                         deq_valid_i,
    input  logic               [        KSC_WORD_W-1:0]                  deq_data_i,
    output logic                                                         free_valid_o,
    output logic               [KSC_RELEASE_LIST_W-1:0]                  free_list_o,
    output logic                                                         item_valid_o,
    output ksc_release_item_t                                            item_o,
    input  logic               [        ItemCountW-1:0]                  item_count_i,
    output logic                                                         word_due_o,
    output ksc_release_word_t                                            word_o,
    output logic               [       KSC_ROUND_W-1:0]                  word_round_o,
    output logic                                                         live_o,
    output logic               [       KSC_ROUND_W-1:0]                  live_index_o,
    output logic                                                         seen_o,
    input  logic                                                         port_drop_i,
    input  logic                                                         stall_i,
    output logic                                                         erasure_o,
    output logic                                                         budget_o,
    output logic                                                         stall_drop_o
);

  localparam int unsigned Rounds = KSC_OPEN_ROUNDS;
  localparam int unsigned Lists = KSC_RELEASE_LISTS;
  localparam int unsigned BudgetW = KSC_RELEASE_BUDGET_W;
  localparam int unsigned BeatsW = KSC_RELEASE_BEATS_W;
  localparam int unsigned CellsW = KSC_RELEASE_CELLS_W;
  localparam int unsigned RsW = KSC_ROUND_SLOT_W;
  // The cut-off flag rises in cycle T - C and the word event in cycle T - 1,
  // each from a compare one cycle earlier
  localparam logic [KSC_CYCLE_W-1:0] CutLead = KSC_CYCLE_W'(KSC_CUTOFF_CYCLES + 1);
  localparam logic [KSC_CYCLE_W-1:0] WordLead = KSC_CYCLE_W'(2);
  localparam logic [KSC_SLOT_W-1:0] LastSlot = KSC_SLOT_W'(KSC_SLOTS - 1);
  // A stalled round is cut this many cycles before its window ends, or at a
  // later stall. Sixteen drops, sixteen walk frees ahead of them in the pick
  // and the pick pipeline fit in this time.
  localparam logic [KSC_PERIOD_W-1:0] StallCutLead = KSC_PERIOD_W'(KSC_STALL_CUT_LEAD);

  // Round index a before b, by their signed distance
  function automatic logic round_before(input logic [KSC_ROUND_W-1:0] a,
                                        input logic [KSC_ROUND_W-1:0] b);
    logic [KSC_ROUND_W-1:0] diff;
    diff = a - b;
    return diff[KSC_ROUND_W-1];
  endfunction

  // ---------------------------------------------------------------------------
  // Cut-off and word events per round slot
  // ---------------------------------------------------------------------------

  logic [Rounds-1:0][KSC_CYCLE_W-1:0] cut_target_q;
  logic [Rounds-1:0][KSC_CYCLE_W-1:0] word_target_q;
  logic [Rounds-1:0] armed_q;
  logic [Rounds-1:0] cut_now_q;
  logic [Rounds-1:0] cut_done_q;
  logic [Rounds-1:0] word_now_q;
  logic [Rounds-1:0] word_done_q;
  logic [Rounds-1:0] opening;

  for (genvar s = 0; s < Rounds; s++) begin : gen_events
    assign opening[s] = strobe_i && (round_index_i[RsW-1:0] == RsW'(s));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        cut_target_q[s] <= '0;
        word_target_q[s] <= '0;
        armed_q[s] <= 1'b0;
        cut_now_q[s] <= 1'b0;
        cut_done_q[s] <= 1'b0;
        word_now_q[s] <= 1'b0;
        word_done_q[s] <= 1'b0;
      end else begin
        cut_target_q[s]  <= due_i[s] - CutLead;
        word_target_q[s] <= due_i[s] - WordLead;
        if (opening[s]) begin
          armed_q[s] <= 1'b1;
          cut_now_q[s] <= 1'b0;
          cut_done_q[s] <= 1'b0;
          word_now_q[s] <= 1'b0;
          word_done_q[s] <= 1'b0;
        end else begin
          cut_now_q[s] <= armed_q[s] && !cut_done_q[s] && !cut_now_q[s] &&
              (cycle_i == cut_target_q[s]);
          word_now_q[s] <= armed_q[s] && !word_done_q[s] && !word_now_q[s] &&
              (cycle_i == word_target_q[s]);
          if (cut_now_q[s]) begin
            cut_done_q[s] <= 1'b1;
          end
          if (word_now_q[s]) begin
            word_done_q[s] <= 1'b1;
          end
        end
      end
    end
  end

  assign closed_o = cut_done_q | cut_now_q;

  // ---------------------------------------------------------------------------
  // Decision walk
  // ---------------------------------------------------------------------------

  logic [Rounds-1:0] cut_pending_q;
  logic [Rounds-1:0] cut_waiting;
  logic walk_start;
  logic [RsW-1:0] start_rs;
  logic start_found;
  logic use_new;
  logic [KSC_SLOTS-1:0] start_used;
  logic [KSC_PERIOD_W-1:0] start_period;
  logic start_proceeds;

  logic walk_active_q;
  logic [RsW-1:0] walk_rs_q;
  logic [KSC_SLOT_W-1:0] walk_slot_q;
  logic [KSC_SLOTS-1:0] walk_used_q;
  logic [BudgetW-1:0] walk_limit_q;
  logic [BudgetW-1:0] budget_q;

  assign cut_waiting = cut_pending_q | cut_now_q;

  always_comb begin
    start_found = 1'b0;
    start_rs = '0;
    for (int unsigned s = 0; s < Rounds; s++) begin
      if (cut_waiting[s] && !start_found) begin
        start_found = 1'b1;
        start_rs = RsW'(s);
      end
    end
  end

  // Version of the round whose walk starts
  assign use_new = ksc_rx_use_new(
      version_i.new_valid, version_i.switch_reached, version_i.switch_index, slot_index_i[start_rs]
  );

  always_comb begin
    if (use_new) begin
      start_used   = slots_new_i;
      start_period = version_i.timing_new.period;
    end else if (version_i.old_valid) begin
      start_used   = slots_old_i;
      start_period = version_i.timing_old.period;
    end else begin
      start_used   = '0;
      start_period = version_i.timing_old.period;
    end
  end

  // Stage A: one entry per cycle
  logic stage_a_valid_q;
  logic walk_done;
  logic stage_a_valid_d;

  assign walk_start = start_found && !walk_active_q && !stage_a_valid_q;
  assign start_proceeds = enable_i && slot_valid_i[start_rs] && (start_used != '0);
  assign walk_done = walk_active_q && (walk_slot_q == LastSlot);
  assign stage_a_valid_d = walk_active_q;

  ksc_release_entry_t walk_entry;
  logic walk_is_data;
  ksc_release_rec_e walk_record;
  logic [BeatsW-1:0] walk_beats;

  assign walk_entry = entry_i[{walk_rs_q, walk_slot_q}];
  assign walk_is_data = walk_used_q[walk_slot_q] && walk_entry.final_seen && ksc_release_is_data(
      walk_entry.status
  );

  always_comb begin
    if (!walk_used_q[walk_slot_q]) begin
      walk_record = REC_UNUSED;
    end else if (walk_is_data) begin
      walk_record = walk_entry.status;
    end else if (walk_entry.started) begin
      walk_record = REC_LATE;
    end else if (walk_entry.final_seen) begin
      walk_record = walk_entry.status;
    end else begin
      walk_record = REC_MISSING;
    end
  end

  always_comb begin
    if (walk_entry.bitmap) begin
      walk_beats = BeatsW'(ksc_beats(walk_entry.distance)) + 1'b1;
    end else begin
      walk_beats = BeatsW'((walk_entry.count + 1'b1) >> 1) + 1'b1;
    end
  end

  logic [RsW-1:0] stage_a_rs_q;
  logic [KSC_SLOT_W-1:0] stage_a_slot_q;
  ksc_release_rec_e stage_a_record_q;
  logic stage_a_data_q;
  logic [BeatsW-1:0] stage_a_beats_q;
  logic [Rounds-1:0] has_word_q;
  logic [Rounds-1:0][KSC_PERIOD_W-1:0] period_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cut_pending_q <= '0;
      walk_active_q <= 1'b0;
      walk_rs_q <= '0;
      walk_slot_q <= '0;
      walk_used_q <= '0;
      walk_limit_q <= '0;
      stage_a_valid_q <= 1'b0;
      stage_a_rs_q <= '0;
      stage_a_slot_q <= '0;
      stage_a_record_q <= REC_UNUSED;
      stage_a_data_q <= 1'b0;
      stage_a_beats_q <= '0;
      period_q <= '0;
    end else begin
      cut_pending_q <= cut_waiting & ~opening;
      if (walk_start) begin
        cut_pending_q[start_rs] <= 1'b0;
        walk_active_q <= start_proceeds;
        walk_rs_q <= start_rs;
        walk_slot_q <= '0;
        walk_used_q <= start_used;
        walk_limit_q <= BudgetW'(start_period) - 1'b1;
        period_q[start_rs] <= start_period;
      end else if (walk_active_q) begin
        walk_slot_q <= walk_slot_q + 1'b1;
        if (walk_done) begin
          walk_active_q <= 1'b0;
        end
      end
      stage_a_valid_q <= stage_a_valid_d;
      stage_a_rs_q <= walk_rs_q;
      stage_a_slot_q <= walk_slot_q;
      stage_a_record_q <= walk_record;
      stage_a_data_q <= walk_is_data;
      stage_a_beats_q <= walk_beats;
    end
  end

  // Stage B: beat budget in slot order. A slot that does not fit is not
  // sent, so it takes no budget and a later, smaller slot may still fit.
  logic [BudgetW:0] budget_sum;
  logic budget_fits;
  logic send_slot;
  ksc_release_rec_e final_record;
  logic stage_b_last;
  logic [Rounds-1:0][KSC_SLOTS-1:0] send_q;
  ksc_release_word_t [Rounds-1:0] word_q;
  logic [KSC_SLOTS-1:0] send_mask_done;

  assign budget_sum = {1'b0, budget_q} + (BudgetW + 1)'(stage_a_beats_q);
  assign budget_fits = budget_sum <= {1'b0, walk_limit_q};
  assign send_slot = stage_a_valid_q && stage_a_data_q && budget_fits;
  assign final_record = (stage_a_data_q && !budget_fits) ? REC_OVERFLOW : stage_a_record_q;
  assign stage_b_last = stage_a_valid_q && (stage_a_slot_q == LastSlot);

  always_comb begin
    send_mask_done = send_q[stage_a_rs_q];
    send_mask_done[stage_a_slot_q] = send_slot;
  end

  assign erasure_o = stage_a_valid_q && (final_record != REC_UNUSED) && !ksc_release_is_data(
      final_record
  );
  assign budget_o = stage_a_valid_q && stage_a_data_q && !budget_fits;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      budget_q <= '0;
      send_q <= '0;
      word_q <= '0;
      has_word_q <= '0;
    end else begin
      has_word_q <= has_word_q & ~opening;
      if (walk_start) begin
        budget_q <= '0;
        has_word_q[start_rs] <= 1'b0;
        send_q[start_rs] <= '0;
      end else if (send_slot) begin
        budget_q <= budget_sum[BudgetW-1:0];
      end
      if (stage_a_valid_q) begin
        word_q[stage_a_rs_q][stage_a_slot_q] <= final_record;
        send_q[stage_a_rs_q][stage_a_slot_q] <= send_slot;
      end
      if (stage_b_last) begin
        has_word_q[stage_a_rs_q] <= 1'b1;
      end
    end
  end

  // Rounds whose walk found data, in walk order
  logic decided_push;
  logic decided_ready;
  logic decided_valid;
  logic decided_pop;
  logic [RsW-1:0] decided_rs;
  logic [$clog2(Rounds+1)-1:0] decided_count;

  assign decided_push = stage_b_last && (send_mask_done != '0);

  ksc_fifo #(
      .WIDTH(RsW),
      .DEPTH(Rounds)
  ) u_decided (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(decided_push),
      .push_ready_o(decided_ready),
      .push_data_i (stage_a_rs_q),
      .pop_valid_o (decided_valid),
      .pop_ready_i (decided_pop),
      .pop_data_o  (decided_rs),
      .count_o     (decided_count)
  );

  // ---------------------------------------------------------------------------
  // Live round
  // ---------------------------------------------------------------------------

  logic [Rounds-1:0] word_events;
  logic word_event;
  logic [RsW-1:0] word_rs;
  logic live_q;
  logic seen_q;
  logic [KSC_ROUND_W-1:0] live_index_q;
  logic [KSC_PERIOD_W-1:0] window_q;
  logic window_end;
  logic drop_event;
  logic stalled_q;
  logic stall_cut_q;

  assign word_events = word_now_q & has_word_q;

  always_comb begin
    word_event = 1'b0;
    word_rs = '0;
    for (int unsigned s = 0; s < Rounds; s++) begin
      if (word_events[s] && !word_event) begin
        word_event = 1'b1;
        word_rs = RsW'(s);
      end
    end
  end

  assign window_end = live_q && (window_q == KSC_PERIOD_W'(1));
  assign drop_event = live_q && (word_event || window_end);

  // Stall cut, registered to keep it off the scheduler's abort path. A stall
  // after the 40-cycle point cuts at once, because a round that fills its
  // budget has beats until T(r + 1), and with L = 3P its slot reopens then.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stalled_q   <= 1'b0;
      stall_cut_q <= 1'b0;
    end else begin
      if (word_event) begin
        stalled_q <= 1'b0;
      end else if (live_q && stall_i) begin
        stalled_q <= 1'b1;
      end
      stall_cut_q <= live_q && !drop_event && stalled_q && (window_q <= StallCutLead + 1'b1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
      seen_q <= 1'b0;
      live_index_q <= '0;
      window_q <= '0;
    end else if (word_event) begin
      live_q <= 1'b1;
      seen_q <= 1'b1;
      live_index_q <= slot_index_i[word_rs];
      window_q <= period_q[word_rs];
    end else if (live_q) begin
      window_q <= window_q - 1'b1;
      if (window_end) begin
        live_q <= 1'b0;
      end
    end
  end

  assign word_due_o = word_event;
  assign word_o = word_q[word_rs];
  assign word_round_o = slot_round_i[word_rs];
  assign live_o = live_q;
  assign live_index_o = live_index_q;
  assign seen_o = seen_q;

  // ---------------------------------------------------------------------------
  // Beat scheduler
  // ---------------------------------------------------------------------------

  typedef enum logic [1:0] {
    SCHED_IDLE  = 2'd0,
    SCHED_PATCH = 2'd1,
    SCHED_CELLS = 2'd2
  } sched_state_e;

  sched_state_e state_q;
  logic [RsW-1:0] sched_rs_q;
  logic [KSC_ROUND_W-1:0] sched_round_q;
  logic [KSC_ROUND_W-1:0] sched_index_q;
  logic [KSC_SLOTS-1:0] mask_q;
  logic [KSC_SLOT_W-1:0] slot_q;
  logic [CellsW-1:0] cells_left_q;

  logic pipe1_valid_q;
  logic pipe1_cell_q;
  ksc_release_item_t pipe1_item_q;
  logic pipe2_valid_q;
  logic pipe2_cell_q;
  ksc_release_item_t pipe2_item_q;

  logic space;
  logic abort;
  logic stale;
  logic [KSC_ROUND_W-1:0] decided_round;
  logic [KSC_ROUND_W-1:0] decided_index;
  logic [KSC_SLOT_W-1:0] first_slot;
  logic [KSC_SLOTS-1:0] first_mask;
  ksc_release_entry_t patch_entry;
  ksc_release_entry_t cell_entry;
  logic [CellsW-1:0] patch_cells;
  ksc_patch_beat_t patch_beat;
  logic issue_patch;
  logic issue_cell;
  logic [KSC_SLOTS-1:0] mask_after;

  assign space = (32'(item_count_i) + 32'(pipe1_valid_q) + 32'(pipe2_valid_q)) < ITEM_DEPTH;
  assign abort = (drop_event || stall_cut_q) && (state_q != SCHED_IDLE) &&
      (sched_index_q == live_index_q);
  assign decided_round = slot_round_i[decided_rs];
  assign decided_index = slot_index_i[decided_rs];
  assign stale = seen_q && (round_before(
      decided_index, live_index_q
  ) || (decided_index == live_index_q && !live_q));
  assign decided_pop = decided_valid && (state_q == SCHED_IDLE) && !drop_event;

  always_comb begin
    first_slot = '0;
    for (int s = KSC_SLOTS - 1; s >= 0; s--) begin
      if (mask_q[s]) begin
        first_slot = KSC_SLOT_W'(s);
      end
    end
  end

  assign first_mask  = KSC_SLOTS'(1) << first_slot;
  assign patch_entry = entry_i[{sched_rs_q, first_slot}];
  assign cell_entry  = entry_i[{sched_rs_q, slot_q}];

  always_comb begin
    if (patch_entry.bitmap) begin
      patch_cells = CellsW'(ksc_beats(patch_entry.distance));
    end else begin
      patch_cells = CellsW'((patch_entry.count + 10'd3) >> 2);
    end
  end

  always_comb begin
    patch_beat = '0;
    patch_beat.link = patch_entry.link;
    patch_beat.patch = patch_entry.patch;
    patch_beat.round = sched_round_q;
    patch_beat.distance = patch_entry.distance;
    patch_beat.slot = first_slot;
    patch_beat.reset = patch_entry.reset;
    patch_beat.bitmap = patch_entry.bitmap;
    patch_beat.count = patch_entry.count;
  end

  assign issue_patch = (state_q == SCHED_PATCH) && space && !abort;
  assign issue_cell  = (state_q == SCHED_CELLS) && space && !abort;

  always_comb begin
    mask_after = mask_q;
    if (issue_patch && (patch_cells == '0)) begin
      mask_after = mask_q & ~first_mask;
    end else if (issue_cell && (cells_left_q == CellsW'(1))) begin
      mask_after[slot_q] = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= SCHED_IDLE;
      sched_rs_q <= '0;
      sched_round_q <= '0;
      sched_index_q <= '0;
      mask_q <= '0;
      slot_q <= '0;
      cells_left_q <= '0;
    end else begin
      unique case (state_q)
        SCHED_IDLE: begin
          if (decided_pop && !stale) begin
            state_q <= SCHED_PATCH;
            sched_rs_q <= decided_rs;
            sched_round_q <= decided_round;
            sched_index_q <= decided_index;
            mask_q <= send_q[decided_rs];
          end
        end
        SCHED_PATCH: begin
          if (abort) begin
            state_q <= SCHED_IDLE;
          end else if (issue_patch) begin
            mask_q <= mask_after;
            slot_q <= first_slot;
            cells_left_q <= patch_cells;
            if (patch_cells != '0) begin
              state_q <= SCHED_CELLS;
            end else if (mask_after == '0) begin
              state_q <= SCHED_IDLE;
            end
          end
        end
        SCHED_CELLS: begin
          if (abort) begin
            state_q <= SCHED_IDLE;
          end else if (issue_cell) begin
            mask_q <= mask_after;
            cells_left_q <= cells_left_q - 1'b1;
            if (cells_left_q == CellsW'(1)) begin
              state_q <= (mask_after == '0) ? SCHED_IDLE : SCHED_PATCH;
            end
          end
        end
        default: state_q <= SCHED_IDLE;
      endcase
    end
  end

  assign deq_valid_o = issue_cell;
  assign deq_list_o  = {sched_rs_q, slot_q};

  // Item pipeline, aligned with the two-cycle store read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pipe1_valid_q <= 1'b0;
      pipe1_cell_q  <= 1'b0;
      pipe1_item_q  <= '0;
      pipe2_valid_q <= 1'b0;
      pipe2_cell_q  <= 1'b0;
      pipe2_item_q  <= '0;
    end else begin
      pipe1_valid_q <= issue_patch || issue_cell;
      pipe1_cell_q  <= issue_cell;
      if (issue_patch) begin
        pipe1_item_q.kind  <= ITEM_PATCH;
        pipe1_item_q.last  <= (patch_cells == '0);
        pipe1_item_q.patch <= patch_entry.patch;
        pipe1_item_q.round <= sched_round_q;
        pipe1_item_q.index <= sched_index_q;
        pipe1_item_q.data  <= patch_beat;
      end else if (issue_cell) begin
        pipe1_item_q.kind  <= cell_entry.bitmap ? ITEM_BITMAP : ITEM_DEFECT;
        pipe1_item_q.last  <= (cells_left_q == CellsW'(1));
        pipe1_item_q.patch <= cell_entry.patch;
        pipe1_item_q.round <= sched_round_q;
        pipe1_item_q.index <= sched_index_q;
        pipe1_item_q.data  <= '0;
      end
      pipe2_valid_q <= pipe1_valid_q;
      pipe2_cell_q  <= pipe1_cell_q;
      pipe2_item_q  <= pipe1_item_q;
    end
  end

  always_comb begin
    item_o = pipe2_item_q;
    if (pipe2_cell_q) begin
      item_o.data = deq_data_i;
    end
  end

  assign item_valid_o = pipe2_valid_q;

  // ---------------------------------------------------------------------------
  // List frees and stall drops, one list per cycle
  // ---------------------------------------------------------------------------

  logic [Lists-1:0] free_pending_q;
  logic [Lists-1:0] drop_pending_q;
  logic [Lists-1:0] free_set;
  logic [Lists-1:0] drop_set;

  always_comb begin
    free_set = '0;
    drop_set = '0;
    if (walk_start && !start_proceeds) begin
      free_set[start_rs*KSC_SLOTS+:KSC_SLOTS] = '1;
    end
    if (stage_a_valid_q && !send_slot) begin
      free_set[{stage_a_rs_q, stage_a_slot_q}] = 1'b1;
    end
    if (abort) begin
      drop_set[sched_rs_q*KSC_SLOTS+:KSC_SLOTS] = mask_q;
    end
    if (decided_pop && stale) begin
      drop_set[decided_rs*KSC_SLOTS+:KSC_SLOTS] = send_q[decided_rs];
    end
  end

  ksc_rx_release_free u_free (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .free_set_i    (free_set),
      .drop_set_i    (drop_set),
      .list_empty_i  (list_empty_i),
      .port_drop_i   (port_drop_i),
      .deq_valid_i   (deq_valid_o),
      .deq_list_i    (deq_list_o),
      .free_pending_o(free_pending_q),
      .drop_pending_o(drop_pending_q),
      .free_valid_o  (free_valid_o),
      .free_list_o   (free_list_o),
      .stall_drop_o  (stall_drop_o)
  );

  logic unused;

  assign unused = ^{walk_entry, patch_entry, cell_entry, round_index_i, decided_count};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `KSC_ASSERT_KNOWN(ControlKnown, {strobe_i, enable_i, deq_valid_i, port_drop_i})
  `KSC_ASSERT(WalkBeforeWord, (word_now_q & cut_waiting) == '0)
  `KSC_ASSERT(WalkDoneBeforeWord, walk_active_q |-> !word_now_q[walk_rs_q])
  `KSC_ASSERT(OneWordAtATime, $onehot0(word_events))
  `KSC_ASSERT(DecidedRoom, decided_push |-> decided_ready)
  `KSC_ASSERT(StoreReadAligned, deq_valid_i == (pipe2_valid_q && pipe2_cell_q))
  `KSC_ASSERT(ItemRoom, (32'(item_count_i) + 32'(pipe1_valid_q) + 32'(pipe2_valid_q)) <= ITEM_DEPTH)
  `KSC_ASSERT(CellsNotEmpty, issue_cell |-> !list_empty_i[deq_list_o])
  `KSC_ASSERT(
      OpenedSlotIdle,
      strobe_i |-> ((free_pending_q[round_index_i[RsW-1:0]*KSC_SLOTS+:KSC_SLOTS] == '0) && (drop_pending_q[round_index_i[RsW-1:0]*KSC_SLOTS+:KSC_SLOTS] == '0)))
  `KSC_ASSERT(StallCutInWindow, stall_cut_q |-> live_q)
  `KSC_ASSERT(SchedulerNotInOpenedSlot,
              strobe_i |-> !((state_q != SCHED_IDLE) && (sched_rs_q == round_index_i[RsW-1:0])))

`ifndef SYNTHESIS
  // A round cut for a stall must hold no list once its window is over. The
  // 40-cycle lead is only argued from the pipeline, and a port discard holds
  // a drop back, so we check it in every run.
  logic cut_seen_q;
  logic [RsW-1:0] cut_rs_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cut_seen_q <= 1'b0;
      cut_rs_q   <= '0;
    end else if (drop_event) begin
      cut_seen_q <= 1'b0;
    end else if (stall_cut_q) begin
      cut_seen_q <= 1'b1;
      cut_rs_q   <= live_index_q[RsW-1:0];
    end
  end

  `KSC_ASSERT(
      StalledRoundFreed,
      (drop_event && cut_seen_q) |=> ((&list_empty_i[cut_rs_q*KSC_SLOTS+:KSC_SLOTS]) && (drop_pending_q[cut_rs_q*KSC_SLOTS+:KSC_SLOTS] == '0)))
`endif

endmodule
