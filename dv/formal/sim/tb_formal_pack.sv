// Random segments through the reconstruction packer harness with a tracked record
`timescale 1ns / 1ps

module tb_formal_pack;

  import ksc_pkg::*;
  import ksc_rx_recon_pkg::*;

  parameter int unsigned CYCLES = 40000;
  // Also follow a segment end to its last cell
  parameter bit FINAL = 1'b0;
  localparam int unsigned Width = 4;

  logic clk;
  logic rst_n;
  logic init;
  logic context_valid;
  ksc_recon_context_t segment_context;
  logic [Width-1:0] index_valid;
  logic [Width-1:0][KSC_STAB_W-1:0] index;
  logic end_marker;
  ksc_recon_layout_t layout;
  logic [KSC_DIST_W-1:0] distance;
  logic pick;
  logic [1:0] pick_lane;

  ksc_formal_pack #(
      .DECODE_WIDTH(Width),
      .RECORDS     (1'b1),
      .FINAL       (FINAL)
  ) u_harness (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .init_i         (init),
      .context_valid_i(context_valid),
      .context_i      (segment_context),
      .index_valid_i  (index_valid),
      .index_i        (index),
      .end_i          (end_marker),
      .layout_i       (layout),
      .distance_i     (distance),
      .pick_i         (pick),
      .pick_lane_i    (pick_lane)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  int unsigned tracked;
  int unsigned segments;
  int unsigned finals;

  if (FINAL) begin : gen_final_count
    always @(posedge clk) begin
      if (rst_n && u_harness.gen_final.tracked_last) begin
        finals <= finals + 1;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && u_harness.gen_records.tracked_cell) begin
      tracked <= tracked + 1;
    end
    if (rst_n && end_marker) begin
      segments <= segments + 1;
    end
  end

  // The segment being sent
  bit open;
  bit status_only;
  int unsigned left;
  int unsigned next_index;
  int unsigned stabilizers;

  initial begin
    rst_n = 1'b0;
    init = 1'b1;
    tracked = 0;
    segments = 0;
    finals = 0;
    open = 1'b0;
    context_valid = 1'b0;
    segment_context = '0;
    index_valid = '0;
    index = '0;
    end_marker = 1'b0;
    layout = '0;
    distance = 4'd1;
    pick = 1'b0;
    pick_lane = '0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    init  <= 1'b0;
    for (int unsigned c = 0; c < CYCLES; c++) begin
      automatic ksc_recon_context_t next_context = '0;
      automatic logic [Width-1:0] valid = '0;
      automatic logic [Width-1:0][KSC_STAB_W-1:0] indices = '0;
      automatic bit push = 1'b0;
      automatic bit finish = 1'b0;

      // A new segment opens with its context when the queue has room
      if (!open && u_harness.context_ready && $urandom_range(3) != 0) begin
        automatic logic [KSC_DIST_W-1:0] code = KSC_DIST_W'($urandom_range(1, 12));
        stabilizers = int'(ksc_stabilizers(code));
        status_only = ($urandom_range(7) == 0);
        left = status_only ? 0 : $urandom_range(($urandom_range(3) == 0) ? 40 : 9);
        if (left > stabilizers) begin
          left = stabilizers;
        end
        next_index = 0;
        next_context = {$urandom(), $urandom()};
        next_context.status_only = status_only;
        next_context.distance = code;
        next_context.cells = KSC_RECON_CELLS_W'((left + 3) / 4 + $urandom_range(2));
        if (next_context.cells == '0) begin
          next_context.cells = 1;
        end
        distance <= code;
        layout.half <= ksc_stabilizers(code) >> 1;
        layout.width <= ksc_row_width(code);
        layout.reciprocal <= KSC_RECON_ROW_RECIPROCAL[code];
        push = 1'b1;
        open = 1'b1;
      end

      // Ascending indices below n, from lane 0
      if (open && $urandom_range(3) != 0) begin
        for (int unsigned lane = 0; lane < Width; lane++) begin
          if (left != 0 && $urandom_range(4) != 0 && (lane == 0 || valid[lane-1])) begin
            next_index = next_index + $urandom_range(stabilizers - next_index - left);
            valid[lane] = 1'b1;
            indices[lane] = KSC_STAB_W'(next_index);
            next_index++;
            left--;
          end
        end
        if (left == 0 && $urandom_range(1) != 0) begin
          finish = 1'b1;
          open = 1'b0;
        end
      end

      context_valid <= push;
      segment_context <= next_context;
      index_valid <= valid;
      index <= indices;
      end_marker <= finish;
      pick <= ($urandom_range(3) == 0);
      pick_lane <= 2'($urandom_range(3));
      @(posedge clk);
    end
    $display("%0d segments, %0d tracked records and %0d last cells checked", segments, tracked,
             finals);
    if (segments > 1000 && tracked > 1000 && (!FINAL || finals > 1000)) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED (too few segments or tracked records)");
    end
    $finish;
  end

endmodule
