// Proof harness of the reconstruction packer. The proof front end does not
// read the packer's concurrent assertions, so we restate each one under its
// own name on the packer's signals, and turn its input rules into assumptions
// on our own count of the segments open at its inputs. The invariants that
// INDUCTION adds read the mapper stages and the context queue's registers by
// hierarchical name.
`include "ksc_assert.svh"

module ksc_formal_pack
  import ksc_pkg::*;
  import ksc_rx_recon_pkg::*;
#(
    parameter int unsigned DECODE_WIDTH = 4,
    // Adds the invariants that the induction of WithinReservation needs
    parameter bit          INDUCTION    = 1'b0,
    // Adds the tracked record and its invariants (RecordExact)
    parameter bit          RECORDS      = 1'b0,
    // Adds the tracked segment end and its last cell (FinalExact)
    parameter bit          FINAL        = 1'b0
) (
    input logic                                                  clk_i,
    input logic                                                  rst_ni,
    input logic                                                  init_i,
    input logic                                                  context_valid_i,
    input ksc_recon_context_t                                    context_i,
    input logic               [DECODE_WIDTH-1:0]                 index_valid_i,
    input logic               [DECODE_WIDTH-1:0][KSC_STAB_W-1:0] index_i,
    input logic                                                  end_i,
    input ksc_recon_layout_t                                     layout_i,
    // The segment's distance, and the record to track
    input logic               [  KSC_DIST_W-1:0]                 distance_i,
    input logic                                                  pick_i,
    input logic               [               1:0]               pick_lane_i
);

  localparam int unsigned Contexts = 4;
  localparam int unsigned OpenPtrW = 3;
  localparam int unsigned RecordsW = KSC_RECON_CELLS_W + 2;

  logic context_ready;
  logic enq_valid;
  logic [KSC_PORT_W-1:0] enq_port;
  ksc_cell_t enq_cell;
  logic release_valid;
  logic [KSC_PORT_W-1:0] release_port;
  logic [KSC_RECON_CELLS_W-1:0] release_cells;
  logic idle;

  ksc_rx_recon_pack #(
      .LINK        (0),
      .DECODE_WIDTH(DECODE_WIDTH),
      .CONTEXTS    (Contexts)
  ) u_pack (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .context_valid_i(context_valid_i),
      .context_ready_o(context_ready),
      .context_i      (context_i),
      .index_valid_i  (index_valid_i),
      .index_i        (index_i),
      .end_i          (end_i),
      .layout_i       (layout_i),
      .enq_valid_o    (enq_valid),
      .enq_port_o     (enq_port),
      .enq_cell_o     (enq_cell),
      .release_valid_o(release_valid),
      .release_port_o (release_port),
      .release_cells_o(release_cells),
      .idle_o         (idle)
  );

  // Segments open at the inputs
  logic [(1<<OpenPtrW)-1:0] open_status_q;
  logic [(1<<OpenPtrW)-1:0][KSC_RECON_CELLS_W-1:0] open_cells_q;
  ksc_recon_context_t [(1<<OpenPtrW)-1:0] open_context_q;
  logic [OpenPtrW-1:0] open_write_q;
  logic [OpenPtrW-1:0] open_read_q;
  logic [OpenPtrW:0] open_count_q;
  logic [RecordsW-1:0] records_q;

  logic [RecordsW-1:0] arriving;
  logic [RecordsW-1:0] records_after;
  logic oldest_status;
  logic [KSC_RECON_CELLS_W-1:0] oldest_cells;
  ksc_recon_context_t oldest_context;

  always_comb begin
    arriving = '0;
    for (int i = 0; i < DECODE_WIDTH; i++) begin
      arriving = arriving + RecordsW'(index_valid_i[i]);
    end
  end

  assign records_after = records_q + arriving;

  // A context pushed in this cycle is open already
  assign oldest_status = (open_count_q != '0) ? open_status_q[open_read_q] : context_i.status_only;
  assign oldest_cells  = (open_count_q != '0) ? open_cells_q[open_read_q] : context_i.cells;
  assign oldest_context = (open_count_q != '0) ? open_context_q[open_read_q] : context_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_status_q <= '0;
      open_cells_q <= '0;
      open_context_q <= '0;
      open_write_q <= '0;
      open_read_q <= '0;
      open_count_q <= '0;
      records_q <= '0;
    end else begin
      if (context_valid_i) begin
        open_status_q[open_write_q] <= context_i.status_only;
        open_cells_q[open_write_q] <= context_i.cells;
        open_context_q[open_write_q] <= context_i;
        open_write_q <= open_write_q + 1'b1;
      end
      if (end_i) begin
        open_read_q <= open_read_q + 1'b1;
        records_q   <= '0;
      end else begin
        records_q <= records_after;
      end
      open_count_q <= open_count_q + (OpenPtrW + 1)'(context_valid_i) - (OpenPtrW + 1)'(end_i);
    end
  end

  ksc_formal_reset u_reset (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .init_i (init_i),
      .first_o()
  );

`ifdef FORMAL
  // Input rules of the packer
  always_comb begin
    if (rst_ni) begin
      // ContextPushTaken: the front end pushes a context only while there is room
      assume (!context_valid_i || context_ready);
      // ValidIsPrefix: decoder lanes fill from lane 0
      assume (((index_valid_i + 1'b1) & index_valid_i) == '0);
      // Records and end markers belong to a segment whose context was pushed
      // no later than the same cycle, and a status segment has no records
      if ((index_valid_i != '0) || end_i) begin
        assume ((open_count_q != '0) || context_valid_i);
      end
      if (index_valid_i != '0) begin
        assume (!oldest_status);
      end
      // The reservation holds every record of its segment, and at least one cell
      if (context_valid_i) begin
        assume (context_i.cells != '0);
      end
      assume ((records_after >> 2) + RecordsW'(records_after[1:0] != '0) <=
              RecordsW'(oldest_cells));
      assume (records_after < RecordsW'(1 << KSC_COUNT_W));
    end
  end

  // The packer's assertions
  CloseHasContext :
  assert property (@(posedge clk_i) !rst_ni || !u_pack.closing || u_pack.context_head_valid);
  StatusHasNoRecords :
  assert property (@(posedge clk_i) !rst_ni || !(u_pack.closing && u_pack.context_head.status_only) ||
                   (u_pack.filled == '0));
  RecordsHaveContext :
  assert property (@(posedge clk_i) !rst_ni || (u_pack.stage3_valid_q == '0) ||
                   u_pack.context_head_valid);
  StatusNotOpen :
  assert property (@(posedge clk_i) !rst_ni || (u_pack.stage3_valid_q == '0) ||
                   !u_pack.context_head.status_only);
  WithinReservation :
  assert property (@(posedge clk_i) !rst_ni || !u_pack.closing ||
                   (u_pack.used <= u_pack.context_head.cells));
  QueueFits :
  assert property (@(posedge clk_i) !rst_ni ||
                   (32'(u_pack.queue_count_q) + 32'(u_pack.stored) <= 32'd1 + 32'(u_pack.queue_pop)));
  QueueHoldsOneCell :
  assert property (@(posedge clk_i) !rst_ni || (u_pack.writes != 2'd2) ||
                   (u_pack.queue_count_q == '0));

  if (INDUCTION) begin : gen_induction

    // The packer's context queue holds our open segments and, ahead of them,
    // the segments whose end marker is still in one of the three mapper
    // stages. A stage's records belong to the queue entry that lies as many
    // places behind the head as there are end markers in the stages after it.
    localparam int unsigned Stages = 3;
    localparam int unsigned EntryW = 2;
    localparam logic [RecordsW-1:0] CountLimit = RecordsW'(1 << KSC_COUNT_W);

    logic [Stages:1][DECODE_WIDTH-1:0] stage_valid;
    logic [Stages:1] stage_end;
    logic [Stages:0][RecordsW-1:0] prior;
    logic [Stages:1][RecordsW-1:0] prior_q;
    logic [Stages:1][RecordsW-1:0] reached;
    logic [Stages:1][EntryW-1:0] ends_later;
    logic [Contexts-1:0] stored_status;
    logic [Contexts-1:0][KSC_RECON_CELLS_W-1:0] stored_cells;
    ksc_recon_context_t [Contexts-1:0] stored_context;
    logic [EntryW-1:0] fifo_write;
    logic [EntryW-1:0] fifo_read;
    logic [2:0] fifo_count;
    logic [2:0] pending_ends;
    logic fifo_matches;
    logic open_matches;
    logic entries_match;
    logic head_fits;
    logic [Stages:1] stage_fits;
    logic prior_chain;

    assign stage_valid[1] = u_pack.stage1_valid_q;
    assign stage_valid[2] = u_pack.stage2_valid_q;
    assign stage_valid[3] = u_pack.stage3_valid_q;
    assign stage_end[1] = u_pack.stage1_end_q;
    assign stage_end[2] = u_pack.stage2_end_q;
    assign stage_end[3] = u_pack.stage3_end_q;
    assign fifo_write = u_pack.u_contexts.write_ptr_q;
    assign fifo_read = u_pack.u_contexts.read_ptr_q;
    assign fifo_count = u_pack.u_contexts.count_q;

    for (genvar e = 0; e < Contexts; e++) begin : gen_stored
      ksc_recon_context_t stored;

      assign stored = u_pack.u_contexts.storage_q[e];
      assign stored_status[e] = stored.status_only;
      assign stored_cells[e] = stored.cells;
      assign stored_context[e] = stored;
    end

    // Our count of records as each stage's records arrived
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        prior_q <= '0;
      end else begin
        prior_q[1] <= records_q;
        prior_q[2] <= prior_q[1];
        prior_q[3] <= prior_q[2];
      end
    end

    assign prior[0] = records_q;
    assign pending_ends = 3'(stage_end[1]) + 3'(stage_end[2]) + 3'(stage_end[3]);

    for (genvar k = 1; k <= Stages; k++) begin : gen_stage
      logic [RecordsW-1:0] count;
      logic [  EntryW-1:0] entry;

      always_comb begin
        count = '0;
        for (int i = 0; i < DECODE_WIDTH; i++) begin
          count = count + RecordsW'(stage_valid[k][i]);
        end
      end

      assign prior[k]   = prior_q[k];
      assign reached[k] = prior_q[k] + count;
      if (k == Stages) begin : gen_last
        assign ends_later[k] = '0;
      end else begin : gen_earlier
        assign ends_later[k] = ends_later[k+1] + EntryW'(stage_end[k+1]);
      end
      assign entry = fifo_read + ends_later[k];
      assign stage_fits[k] = !((stage_valid[k] != '0) || stage_end[k]) ||
          ((fifo_count > 3'(ends_later[k])) && (reached[k] < CountLimit) &&
          ((reached[k] >> 2) + RecordsW'(reached[k][1:0] != '0) <= RecordsW'(stored_cells[entry])) &&
          (!stored_status[entry] || (reached[k] == '0)));
    end

    // Each stage's count follows from the one after it
    always_comb begin
      prior_chain = (RecordsW'(u_pack.total_q) == prior_q[Stages]);
      for (int k = 0; k < Stages; k++) begin
        if (prior[k] != (stage_end[k+1] ? '0 : reached[k+1])) begin
          prior_chain = 1'b0;
        end
      end
    end

    assign fifo_matches = (fifo_count <= 3'(Contexts)) &&
        (!u_pack.u_contexts.push_ready_q || (fifo_count != 3'(Contexts))) &&
        (u_pack.u_contexts.pop_valid_q == (fifo_count != '0)) &&
        (fifo_read + EntryW'(fifo_count) == fifo_write);
    assign open_matches = (open_count_q <= (OpenPtrW + 1)'(Contexts)) &&
        (4'(fifo_count) == open_count_q + 4'(pending_ends)) &&
        (fifo_write == open_write_q[EntryW-1:0]) &&
        (open_write_q - open_read_q == open_count_q[OpenPtrW-1:0]);

    // Every queued context is one we pushed, newest first
    always_comb begin
      entries_match = 1'b1;
      for (int i = 0; i < Contexts; i++) begin
        if ((3'(i) < fifo_count) &&
            ((stored_cells[EntryW'(fifo_write-EntryW'(i)-1'b1)] !=
            open_cells_q[OpenPtrW'(open_write_q-OpenPtrW'(i)-1'b1)]) ||
            (stored_status[EntryW'(fifo_write-EntryW'(i)-1'b1)] !=
            open_status_q[OpenPtrW'(open_write_q-OpenPtrW'(i)-1'b1)]) ||
            (stored_cells[EntryW'(fifo_write-EntryW'(i)-1'b1)] == '0) ||
            (FINAL && (stored_context[EntryW'(fifo_write-EntryW'(i)-1'b1)] !=
            open_context_q[OpenPtrW'(open_write_q-OpenPtrW'(i)-1'b1)])))) begin
          entries_match = 1'b0;
        end
      end
    end

    assign head_fits = (open_count_q == '0) ? (records_q == '0) :
        ((records_q < CountLimit) &&
        ((records_q >> 2) + RecordsW'(records_q[1:0] != '0) <= RecordsW'(open_cells_q[open_read_q])) &&
        (!open_status_q[open_read_q] || (records_q == '0)));

    FifoMatches :
    assert property (@(posedge clk_i) !rst_ni || fifo_matches);
    OpenMatches :
    assert property (@(posedge clk_i) !rst_ni || open_matches);
    EntriesMatch :
    assert property (@(posedge clk_i) !rst_ni || entries_match);
    HeadFits :
    assert property (@(posedge clk_i) !rst_ni || head_fits);
    PriorChain :
    assert property (@(posedge clk_i) !rst_ni || prior_chain);
    StageFits :
    assert property (@(posedge clk_i) !rst_ni || (&stage_fits));

  end
`endif

  // ---------------------------------------------------------------------------
  // Tracked record
  // ---------------------------------------------------------------------------

  // The specification's record of an index: type, then row and column within
  // the type (the interface specification, "Stabilizer indices")
  function automatic ksc_cell_record_t spec_record(input logic [KSC_STAB_W-1:0] index,
                                                   input logic [KSC_DIST_W-1:0] code);
    ksc_cell_record_t record;
    logic [KSC_STAB_W-1:0] position;
    record = '0;
    for (int unsigned c = 1; c <= 12; c++) begin
      if (code == KSC_DIST_W'(c)) begin
        record.stype = index >= KSC_STAB_W'(2 * c * (c + 1));
        position = record.stype ? index - KSC_STAB_W'(2 * c * (c + 1)) : index;
        record.y = KSC_Y_W'(position / KSC_STAB_W'(c + 1));
        record.x = KSC_X_W'(position % KSC_STAB_W'(c + 1));
      end
    end
    return record;
  endfunction

  function automatic ksc_recon_layout_t layout_of(input logic [KSC_DIST_W-1:0] code);
    ksc_recon_layout_t layout;
    layout.half = ksc_stabilizers(code) >> 1;
    layout.width = ksc_row_width(code);
    layout.reciprocal = KSC_RECON_ROW_RECIPROCAL[code];
    return layout;
  endfunction

  ksc_defect_cell_t enq_defect;
  logic enq_last;
  logic ends_owed_check;
  logic record_exact;

  assign enq_defect = enq_cell.data;
  assign enq_last = enq_valid && enq_cell.tag.last;

  if (RECORDS) begin : gen_records

    logic capture;
    logic active_q;
    logic [2:0] age_q;
    logic [1:0] lane_q;
    logic [RecordsW-1:0] number_q;
    logic [KSC_STAB_W-1:0] index_q;
    logic [KSC_DIST_W-1:0] distance_q;
    ksc_cell_record_t expected_q;
    // Own end marker: 0 not given yet, 1 to 3 in that mapper stage, 4 closed
    logic [2:0] own_end_q;
    // End markers given whose last cell has not left, and those ahead of ours
    logic [3:0] ends_owed_q;
    logic [3:0] ahead_q;
    // Cells out since the last one that was a segment's last
    logic [KSC_RECON_CELLS_W-1:0] out_cells_q;
    logic tracked_cell;
    logic [KSC_RECON_CELLS_W-1:0] cell_number;
    logic [1:0] slot;

    assign capture = pick_i && !active_q && index_valid_i[pick_lane_i];
    assign cell_number = KSC_RECON_CELLS_W'(number_q >> 2);
    assign slot = number_q[1:0];
    assign tracked_cell = active_q && enq_valid && (ahead_q == '0) && (out_cells_q == cell_number);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        active_q <= 1'b0;
        age_q <= '0;
        lane_q <= '0;
        number_q <= '0;
        index_q <= '0;
        distance_q <= '0;
        expected_q <= '0;
        own_end_q <= '0;
        ends_owed_q <= '0;
        ahead_q <= '0;
        out_cells_q <= '0;
      end else begin
        ends_owed_q <= ends_owed_q + 4'(end_i) - 4'(enq_last);
        if (enq_valid) begin
          out_cells_q <= enq_cell.tag.last ? '0 : out_cells_q + 1'b1;
        end

        if (capture) begin
          active_q <= 1'b1;
          age_q <= 3'd1;
          lane_q <= pick_lane_i;
          number_q <= records_q + RecordsW'(pick_lane_i);
          index_q <= index_i[pick_lane_i];
          distance_q <= distance_i;
          expected_q <= spec_record(index_i[pick_lane_i], distance_i);
          own_end_q <= end_i ? 3'd1 : 3'd0;
          ahead_q <= ends_owed_q - 4'(enq_last);
        end else if (active_q) begin
          if (tracked_cell) begin
            active_q <= 1'b0;
          end
          if (age_q != 3'd4) begin
            age_q <= age_q + 1'b1;
          end
          if (own_end_q == '0) begin
            own_end_q <= end_i ? 3'd1 : 3'd0;
          end else if (own_end_q != 3'd4) begin
            own_end_q <= own_end_q + 1'b1;
          end
          if (enq_last && ahead_q != '0) begin
            ahead_q <= ahead_q - 1'b1;
          end
        end
      end
    end

    // The tracked record leaves in cell k / 4 of its segment, slot k mod 4,
    // and its segment's last cell never comes before that cell
    assign record_exact = !active_q || !enq_valid || (ahead_q != '0) ||
        (tracked_cell ? ((enq_cell.tag.kind == CELL_DEFECT) &&
                         (enq_defect.records > 3'(slot)) &&
                         (enq_defect.record[slot] == expected_q)) :
                        (!enq_cell.tag.last && out_cells_q < cell_number));

    // Every end marker given leaves exactly one last cell
    assign ends_owed_check = (ends_owed_q == 4'(u_pack.stage1_end_q) + 4'(u_pack.stage2_end_q) +
        4'(u_pack.stage3_end_q) + 4'(u_pack.queue_count_q != '0 && u_pack.queue_q.queued.tag.last));

`ifdef FORMAL
    // The front end's layout for the segment's distance, and indices below n
    always_comb begin
      if (rst_ni && index_valid_i != '0) begin
        assume (distance_i >= KSC_DIST_CODE_MIN && distance_i <= KSC_DIST_CODE_MAX);
        assume (layout_i == layout_of(distance_i));
        for (int i = 0; i < DECODE_WIDTH; i++) begin
          assume (!index_valid_i[i] || index_i[i] < ksc_stabilizers(distance_i));
        end
      end
    end

    // Where the tracked record is
    ksc_recon_layout_t layout;
    logic [KSC_STAB_W-1:0] position;
    logic [3:0] stage_ends_after;
    logic [RecordsW-1:0] written;
    logic [RecordsW-1:0] out_written;
    logic register_last;
    logic in_stages;
    logic in_part;
    logic in_register;
    logic closed;
    logic location_matches;
    logic count_matches;

    assign layout = layout_of(distance_q);
    assign position = expected_q.stype ? index_q - layout.half : index_q;
    assign closed = (own_end_q == 3'd4);
    assign register_last = (u_pack.queue_count_q != '0) && u_pack.queue_q.queued.tag.last;
    assign written = RecordsW'(u_pack.total_q) - RecordsW'(u_pack.part_count_q);
    assign out_written = (ahead_q == '0) ? RecordsW'({out_cells_q, 2'b00}) : '0;

    always_comb begin
      stage_ends_after = '0;
      if (age_q < 3'd2) stage_ends_after = stage_ends_after + 4'(u_pack.stage2_end_q);
      if (age_q < 3'd3) stage_ends_after = stage_ends_after + 4'(u_pack.stage3_end_q);
    end

    assign in_stages = (age_q <= 3'd3);
    assign in_part = !in_stages && !closed && (number_q >= written);
    assign in_register = !in_stages && !in_part;

    always_comb begin
      location_matches = 1'b1;
      unique case (age_q)
        3'd1: location_matches = u_pack.stage1_valid_q[lane_q] &&
            (u_pack.stage1_index_q[lane_q] == index_q) &&
            (u_pack.stage1_layout_q == layout) &&
            (number_q == gen_induction.prior_q[1] + RecordsW'(lane_q));
        3'd2: location_matches = u_pack.stage2_valid_q[lane_q] &&
            (u_pack.stage2_type_q[lane_q] == expected_q.stype) &&
            (u_pack.stage2_within_q[lane_q] == position) &&
            (u_pack.stage2_row_q[lane_q] == expected_q.y) &&
            (u_pack.stage2_width_q == layout.width) &&
            (number_q == gen_induction.prior_q[2] + RecordsW'(lane_q));
        3'd3: location_matches = u_pack.stage3_valid_q[lane_q] &&
            (u_pack.stage3_record_q[lane_q] == expected_q) &&
            (number_q == gen_induction.prior_q[3] + RecordsW'(lane_q));
        default: begin
          if (in_part) begin
            location_matches = (number_q < RecordsW'(u_pack.total_q)) &&
                (u_pack.part_q[2'(number_q-written)] == expected_q);
          end else begin
            location_matches = (u_pack.queue_count_q != '0) && (ahead_q == '0) &&
                (out_cells_q == cell_number) &&
                (u_pack.queue_q.queued.tag.kind == CELL_DEFECT) &&
                (ksc_defect_cell_t'(u_pack.queue_q.queued.data).records > 3'(slot)) &&
                (ksc_defect_cell_t'(u_pack.queue_q.queued.data).record[slot] == expected_q);
          end
        end
      endcase
    end

    // Segments ahead of ours, our own end marker, and the cells of our
    // segment written so far against those out and in the register
    // Our end marker is the first one given with or after our record
    logic ends_between;

    always_comb begin
      ends_between = 1'b0;
      if (own_end_q != 3'd4) begin
        if (u_pack.stage1_end_q && own_end_q < 3'd1 && age_q >= 3'd1) ends_between = 1'b1;
        if (u_pack.stage2_end_q && own_end_q < 3'd2 && age_q >= 3'd2) ends_between = 1'b1;
        if (u_pack.stage3_end_q && own_end_q < 3'd3 && age_q >= 3'd3) ends_between = 1'b1;
      end
    end

    assign count_matches = (age_q != '0) && (age_q <= 3'd4) && !ends_between &&
        (distance_q >= KSC_DIST_CODE_MIN) && (distance_q <= KSC_DIST_CODE_MAX) &&
        (index_q < ksc_stabilizers(distance_q)) &&
        (expected_q == spec_record(index_q, distance_q)) &&
        (ahead_q == stage_ends_after + 4'(register_last && !closed)) &&
        (own_end_q <= age_q || (own_end_q == 3'd4)) &&
        ((own_end_q == '0) || (own_end_q == 3'd4) ||
         (own_end_q == 3'd1 && u_pack.stage1_end_q) ||
         (own_end_q == 3'd2 && u_pack.stage2_end_q) ||
         (own_end_q == 3'd3 && u_pack.stage3_end_q)) &&

        (closed || (stage_ends_after != '0) ||
         (written == out_written + RecordsW'({(ahead_q == '0 && u_pack.queue_count_q != '0), 2'b00}))) &&
        (!closed || (in_register && (ahead_q == '0)));

    // Mapper lanes fill from lane 0, and the packer's cells so far are whole
    logic packer_whole;

    assign packer_whole = (written[1:0] == 2'b00) && (u_pack.part_count_q <= 3'd4) &&
        (KSC_COUNT_W'(u_pack.part_count_q) <= u_pack.total_q) &&
        (register_last ? (written == '0) :
         (written == RecordsW'({out_cells_q + KSC_RECON_CELLS_W'(u_pack.queue_count_q), 2'b00}))) &&
        (((u_pack.stage1_valid_q + 1'b1) & u_pack.stage1_valid_q) == '0) &&
        (((u_pack.stage2_valid_q + 1'b1) & u_pack.stage2_valid_q) == '0) &&
        (((u_pack.stage3_valid_q + 1'b1) & u_pack.stage3_valid_q) == '0);

    RecordExact :
    assert property (@(posedge clk_i) !rst_ni || record_exact);
    PackerWhole :
    assert property (@(posedge clk_i) !rst_ni || packer_whole);
    EndsOwed :
    assert property (@(posedge clk_i) !rst_ni || ends_owed_check);
    RecordWhere :
    assert property (@(posedge clk_i) !rst_ni || !active_q || location_matches);
    RecordCounts :
    assert property (@(posedge clk_i) !rst_ni || !active_q || count_matches);
`else
    `KSC_ASSERT(RecordExact, record_exact)
    `KSC_ASSERT(EndsOwed, ends_owed_check)
`endif

  end else begin : gen_no_records
    assign record_exact = 1'b1;
    assign ends_owed_check = 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Tracked segment end
  // ---------------------------------------------------------------------------

  // A patch round's last cell as the interface specification has it: a FINAL
  // cell when the round has no records and its last DEFECT cell otherwise,
  // with the segment's tag and port, and the final information of its status,
  // record count, distance and reset flag
  function automatic logic final_matches(input ksc_cell_t written_cell, input logic [KSC_PORT_W-1:0] port,
                                         input ksc_recon_context_t segment,
                                         input logic [KSC_COUNT_W-1:0] count);
    ksc_defect_cell_t body;
    ksc_final_info_t info;
    body = written_cell.data;
    info = body.final_info;
    return (written_cell.tag.kind == ((count == '0) ? CELL_FINAL : CELL_DEFECT)) && written_cell.tag.last &&
        (written_cell.tag.link == KSC_LINK_W'(0)) && (written_cell.tag.patch == segment.patch) &&
        (written_cell.tag.slot == segment.slot) && (written_cell.tag.round_slot == segment.round_slot) &&
        (port == segment.port) && (info.status == segment.status) && (info.count == count) &&
        (info.distance == segment.distance) && (info.reset == segment.reset) &&
        (info.reserved == '0);
  endfunction

  logic final_exact;

  if (FINAL) begin : gen_final

    logic capture;
    logic active_q;
    // Our end marker in mapper stage 1 to 3, or 4 once its segment closed
    logic [2:0] age_q;
    ksc_recon_context_t segment_q;
    logic [KSC_COUNT_W-1:0] count_q;
    logic [3:0] ends_owed_q;
    logic [3:0] ahead_q;
    logic tracked_last;

    assign capture = pick_i && !active_q && end_i;
    assign tracked_last = active_q && enq_last && (ahead_q == '0);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        active_q <= 1'b0;
        age_q <= '0;
        segment_q <= '0;
        count_q <= '0;
        ends_owed_q <= '0;
        ahead_q <= '0;
      end else begin
        ends_owed_q <= ends_owed_q + 4'(end_i) - 4'(enq_last);

        if (capture) begin
          active_q <= 1'b1;
          age_q <= 3'd1;
          segment_q <= oldest_context;
          count_q <= KSC_COUNT_W'(records_after);
          ahead_q <= ends_owed_q - 4'(enq_last);
        end else if (active_q) begin
          if (tracked_last) begin
            active_q <= 1'b0;
          end
          if (age_q != 3'd4) begin
            age_q <= age_q + 1'b1;
          end
          if (enq_last && ahead_q != '0) begin
            ahead_q <= ahead_q - 1'b1;
          end
        end
      end
    end

    assign final_exact = !tracked_last || final_matches(enq_cell, enq_port, segment_q, count_q);

`ifdef FORMAL
    // Where the tracked end marker is, with the context and record count that
    // its close will use
    logic register_last;
    logic [3:0] ends_after;
    logic [1:0] entry_later;
    logic location_matches;
    logic [RecordsW-1:0] reached;
    logic stage_end;

    assign register_last = (u_pack.queue_count_q != '0) && u_pack.queue_q.queued.tag.last;

    always_comb begin
      ends_after = '0;
      if (age_q < 3'd2) ends_after = ends_after + 4'(u_pack.stage2_end_q);
      if (age_q < 3'd3) ends_after = ends_after + 4'(u_pack.stage3_end_q);
      unique case (age_q)
        3'd1: begin
          entry_later = gen_induction.ends_later[1];
          reached = gen_induction.reached[1];
          stage_end = u_pack.stage1_end_q;
        end
        3'd2: begin
          entry_later = gen_induction.ends_later[2];
          reached = gen_induction.reached[2];
          stage_end = u_pack.stage2_end_q;
        end
        default: begin
          entry_later = gen_induction.ends_later[3];
          reached = gen_induction.reached[3];
          stage_end = u_pack.stage3_end_q;
        end
      endcase
    end

    always_comb begin
      if (age_q == 3'd4) begin
        location_matches = (ahead_q == '0) && (u_pack.queue_count_q != '0) &&
            final_matches(u_pack.queue_q.queued, u_pack.queue_q.port, segment_q, count_q);
      end else begin
        location_matches = (age_q != '0) && stage_end &&
            (ahead_q == ends_after + 4'(register_last)) &&
            (gen_induction.fifo_count > 3'(entry_later)) &&
            (gen_induction.stored_context[2'(gen_induction.fifo_read + entry_later)] == segment_q) &&
            (reached == RecordsW'(count_q)) && (reached < RecordsW'(1 << KSC_COUNT_W));
      end
    end

    // The partial cell holds the segment's last one to four records
    PartHoldsLast :
    assert property (@(posedge clk_i) !rst_ni || ((u_pack.part_count_q <= 3'd4) &&
        (KSC_COUNT_W'(u_pack.part_count_q) <= u_pack.total_q) &&
        ((u_pack.total_q == '0) == (u_pack.part_count_q == '0)) &&
        ((u_pack.total_q[1:0] - u_pack.part_count_q[1:0]) == 2'b00)));
    FinalOwed :
    assert property (@(posedge clk_i) !rst_ni || (ends_owed_q == 4'(u_pack.stage1_end_q) +
        4'(u_pack.stage2_end_q) + 4'(u_pack.stage3_end_q) + 4'(register_last)));
    FinalWhere :
    assert property (@(posedge clk_i) !rst_ni || !active_q || location_matches);
    FinalExact :
    assert property (@(posedge clk_i) !rst_ni || final_exact);
`else
    `KSC_ASSERT(FinalExact, final_exact)
`endif

  end else begin : gen_no_final
    assign final_exact = 1'b1;
  end

  logic unused;

  assign unused = ^{enq_valid, enq_port, enq_cell, release_valid, release_port, release_cells, idle,
                    distance_i, pick_i, pick_lane_i, enq_defect, enq_last, record_exact,
                    ends_owed_check, final_exact, oldest_context};

endmodule
