// Proof harness of the reconstruction packer. The proof front end does not
// read the packer's concurrent assertions, so we restate each one under its
// own name on the packer's signals, and turn its input rules into assumptions
// on our own count of the segments open at its inputs.
`include "ksc_assert.svh"

module ksc_formal_pack
  import ksc_pkg::*;
  import ksc_rx_recon_pkg::*;
#(
    parameter int unsigned DECODE_WIDTH = 4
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

`ifdef FORMAL
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  // Reset in the first cycle only
  always_comb begin
    assume (init_i == first_q);
    if (init_i) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
    end
  end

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
                   (32'(u_pack.queue_count_q) + 32'(u_pack.stored) <= 32'd4 + 32'(u_pack.queue_pop)));
  QueueHoldsOneCell :
  assert property (@(posedge clk_i) !rst_ni || (u_pack.queue_count_q <= 3'd1));
`endif

  logic unused;

  assign unused = ^{enq_valid, enq_port, enq_cell, release_valid, release_port, release_cells, idle};

endmodule
