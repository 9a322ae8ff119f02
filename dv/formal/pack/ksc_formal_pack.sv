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
    parameter bit          INDUCTION    = 1'b0
) (
    input logic                                                  clk_i,
    input logic                                                  rst_ni,
    input logic                                                  init_i,
    input logic                                                  context_valid_i,
    input ksc_recon_context_t                                    context_i,
    input logic               [DECODE_WIDTH-1:0]                 index_valid_i,
    input logic               [DECODE_WIDTH-1:0][KSC_STAB_W-1:0] index_i,
    input logic                                                  end_i,
    input ksc_recon_layout_t                                     layout_i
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
  logic [OpenPtrW-1:0] open_write_q;
  logic [OpenPtrW-1:0] open_read_q;
  logic [OpenPtrW:0] open_count_q;
  logic [RecordsW-1:0] records_q;

  logic [RecordsW-1:0] arriving;
  logic [RecordsW-1:0] records_after;
  logic oldest_status;
  logic [KSC_RECON_CELLS_W-1:0] oldest_cells;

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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_status_q <= '0;
      open_cells_q <= '0;
      open_write_q <= '0;
      open_read_q <= '0;
      open_count_q <= '0;
      records_q <= '0;
    end else begin
      if (context_valid_i) begin
        open_status_q[open_write_q] <= context_i.status_only;
        open_cells_q[open_write_q] <= context_i.cells;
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
            (stored_cells[EntryW'(fifo_write-EntryW'(i)-1'b1)] == '0))) begin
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

  logic unused;

  assign unused = ^{enq_valid, enq_port, enq_cell, release_valid, release_port, release_cells, idle};

endmodule
