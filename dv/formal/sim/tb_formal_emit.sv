// Random rounds, ring contents and packer ready through the pass-two harness.
// The nets that the proof cuts free are forced to the harness's values.
`timescale 1ns / 1ps

module tb_formal_emit;

  import ksc_pkg::*;
  import ksc_tx_coder_pkg::*;

  parameter int unsigned CYCLES = 40000;
  parameter logic [KSC_DIST_W-1:0] DIST_CODE = 4'd1;
  parameter bit PAIR = 1'b0;
  parameter bit INDUCTION = 1'b0;

  logic clk;
  logic rst_n;
  logic init;
  logic offer;
  logic [KSC_WORD_W-1:0] events;
  logic [KSC_WORD_W-1:0] prev;
  logic [1:0] status;
  logic [2:0] coding;
  logic pair;
  logic [2:0] inner;
  ksc_tx_seg_desc_t desc;
  logic [KSC_STORE_ADDR_W-1:0] start;
  logic track;
  logic [7:0] position;
  logic [KSC_STORE_W-1:0] other_word;
  logic [KSC_WORD_W-1:0] other_prev;
  logic [KSC_WORD_W-1:0] other_mask;
  logic pack_ready;

  ksc_formal_emit #(
      .DIST_CODE(DIST_CODE),
      .PAIR     (PAIR),
      .INDUCTION(INDUCTION)
  ) u_harness (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .init_i      (init),
      .offer_i     (offer),
      .events_i    (events),
      .prev_i      (prev),
      .status_i    (status),
      .coding_i    (coding),
      .pair_i      (pair),
      .inner_i     (inner),
      .desc_i      (desc),
      .start_i     (start),
      .track_i     (track),
      .position_i  (position),
      .other_word_i(other_word),
      .other_prev_i(other_prev),
      .other_mask_i(other_mask),
      .pack_ready_i(pack_ready)
  );

  // Pass one and its books see no rounds here, and the packer's ready is
  // forced, so the packer loses slices it did not take. Their assertions are
  // off.
  initial begin
    $assertoff(0, u_harness.u_coder.u_size);
    $assertoff(0, u_harness.u_coder.u_pack);
    $assertoff(0, u_harness.u_coder.RoundsBound);
    $assertoff(0, u_harness.u_coder.WordReadAfterWrite);
    $assertoff(0, u_harness.u_coder.MaskReadAfterWrite);
    force u_harness.u_coder.round_valid = u_harness.offer_valid_q;
    force u_harness.u_coder.round = u_harness.offer_q;
    force u_harness.u_coder.store_rdata = u_harness.store_rdata_q;
    force u_harness.u_coder.prev_rdata = u_harness.prev_rdata_q;
    force u_harness.u_coder.mask_rdata = u_harness.mask_rdata_q;
    force u_harness.u_coder.pack_ready = pack_ready;
  end

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  int unsigned checked;
  int unsigned codings[8];
  int unsigned inners[8];
  int unsigned positions;

  always @(posedge clk) begin
    if (rst_n && u_harness.ours && u_harness.pop) begin
      if (u_harness.position >= u_harness.track_sent_q &&
          u_harness.position < u_harness.slice_end) begin
        positions <= positions + 1;
      end
      if (u_harness.slice.final_slice && u_harness.track_desc_q.kind == SEG_DATA) begin
        checked <= checked + 1;
        codings[u_harness.track_desc_q.coding] <= codings[u_harness.track_desc_q.coding] + 1;
        if (u_harness.track_desc_q.coding == CODING_PAIR) begin
          inners[u_harness.track_inner_q] <= inners[u_harness.track_inner_q] + 1;
        end
      end
    end
  end

  function automatic logic [KSC_WORD_W-1:0] random_events();
    logic [KSC_WORD_W-1:0] word;
    word = {$urandom(), $urandom()};
    case ($urandom_range(3))
      0: word = word & {$urandom(), $urandom()} & {$urandom(), $urandom()};
      1: word = word & {$urandom(), $urandom()};
      2: word = '0;
      default: ;
    endcase
    return word;
  endfunction

  initial begin
    rst_n = 1'b0;
    init = 1'b1;
    checked = 0;
    positions = 0;
    foreach (codings[i]) codings[i] = 0;
    foreach (inners[i]) inners[i] = 0;
    offer = 1'b0;
    events = '0;
    prev = '0;
    status = '0;
    coding = '0;
    pair = 1'b0;
    inner = '0;
    desc = '0;
    start = '0;
    track = 1'b0;
    position = '0;
    other_word = '0;
    other_prev = '0;
    other_mask = '0;
    pack_ready = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    init  <= 1'b0;
    for (int unsigned c = 0; c < CYCLES; c++) begin
      automatic logic [KSC_WORD_W-1:0] next_events = random_events();
      offer <= ($urandom_range(3) != 0);
      events <= next_events;
      // D(r - 1) near round r half of the time, so that masks have set bits
      prev <= ($urandom_range(1) != 0) ? (next_events ^ (random_events() & random_events())) :
                                         random_events();
      status <= ($urandom_range(7) == 0) ? 2'($urandom_range(1, 3)) : 2'd0;
      coding <= 3'($urandom_range(7));
      pair <= ($urandom_range(1) != 0);
      inner <= 3'($urandom_range(7));
      desc <= {$urandom(), $urandom(), $urandom()};
      start <= KSC_STORE_ADDR_W'($urandom);
      track <= ($urandom_range(3) != 0);
      position <= 8'($urandom_range((coding == CODING_RAW) ? 63 : 31));
      other_word <= {$urandom(), $urandom(), $urandom()};
      other_prev <= {$urandom(), $urandom()};
      other_mask <= {$urandom(), $urandom()};
      pack_ready <= ($urandom_range(3) != 0);
      @(posedge clk);
    end
    $display("%0d tracked data rounds, %0d with the position inside; RAW %0d, SPARSE %0d,",
             checked, positions, codings[0], codings[1]);
    $display("RICE2 to RICE6 %0d %0d %0d %0d %0d, PAIR %0d (inner NONE %0d, SPARSE %0d, RICE %0d)",
             codings[2], codings[3], codings[4], codings[5], codings[6], codings[7], inners[0],
             inners[1], inners[2] + inners[3] + inners[4] + inners[5] + inners[6]);
    if (checked > 2000 && positions > 1000 && codings[0] > 0 && codings[1] > 0 && codings[2] > 0 &&
        (!PAIR || (inners[0] > 20 && inners[1] > 20 &&
                   inners[2] + inners[3] + inners[4] + inners[5] + inners[6] > 10))) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED (too few rounds or codings)");
    end
    $finish;
  end

endmodule
