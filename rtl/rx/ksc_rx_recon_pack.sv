// Record mapper and cell packer of reconstruction. Decoded indices pass three
// stages that turn them into (type, row, column) records, and every stage
// carries the layout of its own segment, so one segment's records can follow
// the previous one's without a gap. The packer fills cells of four records and
// closes a segment when the segment's end marker leaves the mapper, taking the
// tag and the reservation from the oldest entry of the segment queue.
`include "ksc_assert.svh"

module ksc_rx_recon_pack
  import ksc_pkg::*;
  import ksc_rx_recon_pkg::*;
#(
    parameter int unsigned LINK = 0,
    parameter int unsigned DECODE_WIDTH = 2,
    parameter int unsigned CONTEXTS = 4
) (
    input  logic                                                       clk_i,
    input  logic                                                       rst_ni,
    input  logic                                                       context_valid_i,
    output logic                                                       context_ready_o,
    input  ksc_recon_context_t                                         context_i,
    input  logic               [     DECODE_WIDTH-1:0]                 index_valid_i,
    input  logic               [     DECODE_WIDTH-1:0][KSC_STAB_W-1:0] index_i,
    input  logic                                                       end_i,
    input  ksc_recon_layout_t                                          layout_i,
    output logic                                                       enq_valid_o,
    output logic               [       KSC_PORT_W-1:0]                 enq_port_o,
    output ksc_cell_t                                                  enq_cell_o,
    output logic                                                       release_valid_o,
    output logic               [       KSC_PORT_W-1:0]                 release_port_o,
    output logic               [KSC_RECON_CELLS_W-1:0]                 release_cells_o,
    output logic                                                       idle_o
);

  localparam int unsigned Records = KSC_RECORDS_PER_CELL;
  localparam int unsigned Merged = Records + DECODE_WIDTH;
  localparam int unsigned FillW = $clog2(Merged + 1);
  localparam int unsigned RowShift = KSC_RECON_RECIP_W;
  localparam int unsigned QueueDepth = 1;
  localparam int unsigned QueueCountW = $clog2(QueueDepth + 1);
  localparam int unsigned ContextCountW = $clog2(CONTEXTS + 1);

  // ---------------------------------------------------------------------------
  // Record mapper
  // ---------------------------------------------------------------------------

  logic [DECODE_WIDTH-1:0] stage1_valid_q;
  logic [DECODE_WIDTH-1:0][KSC_STAB_W-1:0] stage1_index_q;
  logic stage1_end_q;
  ksc_recon_layout_t stage1_layout_q;
  logic [DECODE_WIDTH-1:0] stage2_valid_q;
  logic [DECODE_WIDTH-1:0] stage2_type_q;
  logic [DECODE_WIDTH-1:0][KSC_STAB_W-1:0] stage2_within_q;
  logic [DECODE_WIDTH-1:0][KSC_Y_W-1:0] stage2_row_q;
  logic stage2_end_q;
  logic [KSC_X_W-1:0] stage2_width_q;
  logic [DECODE_WIDTH-1:0] stage3_valid_q;
  ksc_cell_record_t [DECODE_WIDTH-1:0] stage3_record_q;
  logic stage3_end_q;

  logic [DECODE_WIDTH-1:0] index_type;
  logic [DECODE_WIDTH-1:0][KSC_STAB_W-1:0] index_within;
  logic [DECODE_WIDTH-1:0][KSC_STAB_W+KSC_RECON_RECIP_W-1:0] row_product;
  logic [DECODE_WIDTH-1:0][KSC_STAB_W-1:0] column_full;

  for (genvar i = 0; i < DECODE_WIDTH; i++) begin : gen_map
    assign index_type[i] = stage1_index_q[i] >= stage1_layout_q.half;
    assign index_within[i] = index_type[i] ? stage1_index_q[i] - stage1_layout_q.half :
        stage1_index_q[i];
    assign row_product[i] = (KSC_STAB_W + KSC_RECON_RECIP_W)'(index_within[i]) *
        (KSC_STAB_W + KSC_RECON_RECIP_W)'(stage1_layout_q.reciprocal);
    assign column_full[i] = stage2_within_q[i] -
        KSC_STAB_W'(stage2_row_q[i]) * KSC_STAB_W'(stage2_width_q);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage1_valid_q <= '0;
      stage1_index_q <= '0;
      stage1_end_q <= 1'b0;
      stage1_layout_q <= '0;
      stage2_valid_q <= '0;
      stage2_type_q <= '0;
      stage2_within_q <= '0;
      stage2_row_q <= '0;
      stage2_end_q <= 1'b0;
      stage2_width_q <= '0;
      stage3_valid_q <= '0;
      stage3_record_q <= '0;
      stage3_end_q <= 1'b0;
    end else begin
      stage1_valid_q  <= index_valid_i;
      stage1_index_q  <= index_i;
      stage1_end_q    <= end_i;
      stage1_layout_q <= layout_i;

      stage2_valid_q  <= stage1_valid_q;
      stage2_type_q   <= index_type;
      stage2_within_q <= index_within;
      for (int i = 0; i < DECODE_WIDTH; i++) begin
        stage2_row_q[i] <= KSC_Y_W'(row_product[i] >> RowShift);
      end
      stage2_end_q   <= stage1_end_q;
      stage2_width_q <= stage1_layout_q.width;

      stage3_valid_q <= stage2_valid_q;
      for (int i = 0; i < DECODE_WIDTH; i++) begin
        stage3_record_q[i].stype <= stage2_type_q[i];
        stage3_record_q[i].y <= stage2_row_q[i];
        stage3_record_q[i].x <= KSC_X_W'(column_full[i]);
      end
      stage3_end_q <= stage2_end_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Segment contexts
  // ---------------------------------------------------------------------------

  ksc_recon_context_t context_head;
  logic context_head_valid;
  logic context_pop;
  logic [ContextCountW-1:0] contexts;

  ksc_fifo #(
      .WIDTH($bits(ksc_recon_context_t)),
      .DEPTH(CONTEXTS)
  ) u_contexts (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(context_valid_i),
      .push_ready_o(context_ready_o),
      .push_data_i (context_i),
      .pop_valid_o (context_head_valid),
      .pop_ready_i (context_pop),
      .pop_data_o  (context_head),
      .count_o     (contexts)
  );

  // ---------------------------------------------------------------------------
  // Packer
  // ---------------------------------------------------------------------------

  // Up to four records wait in part_q, because a full cell can only leave once
  // the next record or the end marker shows whether it is the segment's last.
  ksc_cell_record_t [Records-1:0] part_q;
  logic [2:0] part_count_q;
  logic [KSC_COUNT_W-1:0] total_q;

  logic [FillW-1:0] arriving;
  logic [FillW-1:0] filled;
  ksc_cell_record_t [Merged-1:0] merged;
  logic [KSC_COUNT_W-1:0] total_after;
  logic overfull;

  always_comb begin
    arriving = '0;
    for (int i = 0; i < DECODE_WIDTH; i++) begin
      arriving = arriving + FillW'(stage3_valid_q[i]);
    end
  end

  assign filled = FillW'(part_count_q) + arriving;
  assign overfull = filled > FillW'(Records);
  assign total_after = total_q + KSC_COUNT_W'(arriving);

  // Arriving records behind the waiting ones
  always_comb begin
    merged = '0;
    for (int i = 0; i < Merged; i++) begin
      if (i < Records && 3'(i) < part_count_q) begin
        merged[i] = part_q[i];
      end else begin
        for (int j = 0; j < DECODE_WIDTH; j++) begin
          if (32'(part_count_q) + j == i) begin
            merged[i] = stage3_record_q[j];
          end
        end
      end
    end
  end

  function automatic ksc_cell_t make_cell(input ksc_cell_kind_e kind, input logic last,
                                          input logic [KSC_WORD_W-1:0] data);
    ksc_cell_t made;
    made.tag.kind = kind;
    made.tag.last = last;
    made.tag.link = KSC_LINK_W'(LINK);
    made.tag.patch = context_head.patch;
    made.tag.slot = context_head.slot;
    made.tag.round_slot = context_head.round_slot;
    made.data = data;
    return made;
  endfunction

  function automatic logic [KSC_WORD_W-1:0] defect_data(
      input ksc_cell_record_t [Records-1:0] records, input logic [2:0] number, input logic last,
      input ksc_final_info_t info);
    ksc_defect_cell_t body;
    body = '0;
    body.records = number;
    for (int i = 0; i < Records; i++) begin
      if (3'(i) < number) begin
        body.record[i] = records[i];
      end
    end
    if (last) begin
      body.final_info = info;
    end
    return body;
  endfunction

  ksc_final_info_t final_info;
  logic [KSC_WORD_W-1:0] final_data;
  ksc_cell_record_t [Records-1:0] rest;
  logic [2:0] rest_count;

  always_comb begin
    final_info = '0;
    final_info.status = context_head.status;
    final_info.count = context_head.status_only ? '0 : total_after;
    final_info.distance = context_head.distance;
    final_info.reset = context_head.reset;
  end

  assign final_data = {final_info, {(KSC_WORD_W - $bits(ksc_final_info_t)) {1'b0}}};
  assign rest_count = 3'(filled - FillW'(Records));

  always_comb begin
    rest = '0;
    for (int i = 0; i < Merged - Records; i++) begin
      rest[i] = merged[Records+i];
    end
  end

  // Cells of this cycle: a full cell, and at a segment's end its last cell
  ksc_recon_out_t first_out;
  ksc_recon_out_t second_out;
  logic [1:0] writes;
  logic closing;
  logic [KSC_RECON_CELLS_W-1:0] used;

  assign closing = stage3_end_q;

  always_comb begin
    first_out = '0;
    second_out = '0;
    first_out.port = context_head.port;
    second_out.port = context_head.port;
    writes = '0;
    if (!closing) begin
      if (overfull) begin
        writes = 2'd1;
        first_out.queued =
            make_cell(CELL_DEFECT, 1'b0, defect_data(merged[Records-1:0], 3'd4, 1'b0, final_info));
      end
    end else if (context_head.status_only || filled == '0) begin
      writes = 2'd1;
      first_out.queued = make_cell(CELL_FINAL, 1'b1, final_data);
    end else if (!overfull) begin
      writes = 2'd1;
      first_out.queued = make_cell(CELL_DEFECT, 1'b1,
                                   defect_data(merged[Records-1:0], 3'(filled), 1'b1, final_info));
    end else begin
      writes = 2'd2;
      first_out.queued =
          make_cell(CELL_DEFECT, 1'b0, defect_data(merged[Records-1:0], 3'd4, 1'b0, final_info));
      second_out.queued =
          make_cell(CELL_DEFECT, 1'b1, defect_data(rest, rest_count, 1'b1, final_info));
    end
  end

  assign context_pop = closing;

  // Cells used by the closing segment
  always_comb begin
    if (context_head.status_only || total_after == '0) begin
      used = KSC_RECON_CELLS_W'(1);
    end else begin
      used = KSC_RECON_CELLS_W'((total_after + KSC_COUNT_W'(3)) >> 2);
    end
  end

  logic release_valid_q;
  logic [KSC_PORT_W-1:0] release_port_q;
  logic [KSC_RECON_CELLS_W-1:0] release_cells_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      part_q <= '0;
      part_count_q <= '0;
      total_q <= '0;
      release_valid_q <= 1'b0;
      release_port_q <= '0;
      release_cells_q <= '0;
    end else begin
      release_valid_q <= closing && (context_head.cells != used);
      release_port_q  <= context_head.port;
      release_cells_q <= context_head.cells - used;

      if (closing) begin
        part_q <= '0;
        part_count_q <= '0;
        total_q <= '0;
      end else if (arriving != '0) begin
        total_q <= total_after;
        if (overfull) begin
          part_q <= rest;
          part_count_q <= rest_count;
        end else begin
          part_q <= merged[Records-1:0];
          part_count_q <= 3'(filled);
        end
      end
    end
  end

  assign release_valid_o = release_valid_q;
  assign release_port_o  = release_port_q;
  assign release_cells_o = release_cells_q;

  // ---------------------------------------------------------------------------
  // Cell register: two writes and one read per cycle
  // ---------------------------------------------------------------------------

  // The first cell of a cycle goes straight out when nothing waits. A close
  // with two cells always follows a cycle with no write, in which a waiting
  // cell leaves, so one register holds every cell that can't go out at once.
  ksc_recon_out_t queue_q;
  logic [QueueCountW-1:0] queue_count_q;
  logic queue_pop;
  logic bypass;
  logic [1:0] stored;
  ksc_recon_out_t store_cell;

  assign queue_pop = (queue_count_q != '0);
  assign bypass = !queue_pop && (writes != '0);
  assign stored = bypass ? writes - 2'd1 : writes;
  assign store_cell = bypass ? second_out : first_out;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_q <= '0;
      queue_count_q <= '0;
    end else begin
      if (stored != '0) begin
        queue_q <= store_cell;
      end
      queue_count_q <= QueueCountW'(stored != '0);
    end
  end

  assign enq_valid_o = queue_pop || bypass;
  assign enq_port_o = queue_pop ? queue_q.port : first_out.port;
  assign enq_cell_o = queue_pop ? queue_q.queued : first_out.queued;

  assign idle_o = (contexts == '0) && (queue_count_q == '0);

  logic unused;

  assign unused = ^{stage1_layout_q.width, context_head_valid};

  // Assertions
  `KSC_ASSERT_KNOWN(ControlKnown, {context_valid_i, index_valid_i, end_i})
  `KSC_ASSERT(ContextPushTaken, context_valid_i |-> context_ready_o)
  `KSC_ASSERT(CloseHasContext, closing |-> context_head_valid)
  `KSC_ASSERT(StatusHasNoRecords, (closing && context_head.status_only) |-> (filled == '0))
  `KSC_ASSERT(RecordsHaveContext, (stage3_valid_q != '0) |-> context_head_valid)
  `KSC_ASSERT(StatusNotOpen, (stage3_valid_q != '0) |-> !context_head.status_only)
  `KSC_ASSERT(WithinReservation, closing |-> (used <= context_head.cells))
  `KSC_ASSERT(QueueFits, 32'(queue_count_q) + 32'(stored) <= QueueDepth + 32'(queue_pop))
  `KSC_ASSERT(QueueHoldsOneCell, (writes == 2'd2) |-> (queue_count_q == '0))
  `KSC_ASSERT(ValidIsPrefix, ((index_valid_i + 1'b1) & index_valid_i) == '0)
  `KSC_COVER(TwoCellClose, writes == 2'd2)

endmodule
