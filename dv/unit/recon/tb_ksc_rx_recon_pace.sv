// Reconstruction pace: back-to-back identical segments at d = 25, checked
// against the time per segment that the interface specification gives
// ("Receive path delay")
`timescale 1ns / 1ps

module tb_ksc_rx_recon_pace;

  import ksc_pkg::*;
  import tb_ksc_common_pkg::*;

  localparam int unsigned Code = 12;
  localparam int unsigned FieldBits = 10;
  localparam int unsigned RawWords = 10;
  localparam int unsigned RawBytes = 78;
  localparam int unsigned RawSpacing = 7;
  localparam int unsigned Lanes = 4;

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

  assign reserve_ok = reserve_valid;

  ksc_rx_recon #(
      .LINK(0)
  ) dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .seg_valid_i      (seg_valid),
      .seg_ready_o      (seg_ready),
      .seg_i            (seg),
      .map_old_i        (map),
      .map_new_i        (map),
      .version_i        (version),
      .round_i          (seg.desc.round),
      .round_index_i    (seg.desc.round_index),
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
      .report_valid_o   (),
      .report_seq_o     (),
      .count_pair_o     (),
      .count_reference_o()
  );

  // Round strobe when the round steps by one, a counter write when it jumps
  logic strobe;
  logic reference_clear;
  logic [KSC_ROUND_W-1:0] round_seen;

  always @(posedge clk) begin
    round_seen <= seg.desc.round;
  end

  assign strobe = rst_n && (seg.desc.round == round_seen + 1'b1);
  assign reference_clear = rst_n && (seg.desc.round != round_seen) && !strobe;

  tb_ksc_clock u_clock (
      .clk_o (clk),
      .rst_no(rst_n)
  );

  int cycle_count;
  int first_head;
  int last_cell;
  int closed;

  always @(posedge clk) begin
    cycle_count++;
    if (enq_valid && enq_cell.tag.last) begin
      closed++;
      last_cell = cycle_count;
    end
  end

  function automatic int ceil_div(int value, int divisor);
    return (value + divisor - 1) / divisor;
  endfunction

  function automatic int max_of(int a, int b);
    return (a > b) ? a : b;
  endfunction

  task automatic send_word(ksc_rx_payload_t item);
    seg_valid <= 1'b1;
    seg <= item;
    @(posedge clk);
    while (!seg_ready) @(posedge clk);
  endtask

  // SPARSE fields 0, 3, 6, ... of one segment
  task automatic send_sparse(int number, int codes);
    logic [1023:0] bits;
    ksc_rx_payload_t item;
    int length;
    int words;
    bits = '0;
    for (int c = 0; c < codes; c++) bits[FieldBits*c+:FieldBits] = FieldBits'(3 * c);
    length = ceil_div(FieldBits * codes, 8);
    words = max_of(1, ceil_div(length, 8));
    item = '0;
    item.desc.kind = SEG_DATA;
    item.desc.status = REC_DATA;
    item.desc.coding = CODING_SPARSE;
    item.desc.patch = KSC_PATCH_W'(number % 16);
    item.desc.distance = KSC_DIST_W'(Code);
    item.desc.round = KSC_ROUND_W'(number / 16);
    item.desc.round_index = KSC_ROUND_W'(number / 16);
    item.desc.length = KSC_LEN_W'(length);
    for (int w = 0; w < words; w++) begin
      item.first = (w == 0);
      item.last  = (w == words - 1);
      item.bytes = 4'((length - 8 * w > 8) ? 8 : length - 8 * w);
      item.data  = bits[64*w+:64];
      send_word(item);
    end
  endtask

  // RAW with every seventh bit set, up to the given count
  task automatic send_raw(int number, int ones);
    logic [639:0] bits;
    ksc_rx_payload_t item;
    bits = '0;
    for (int c = 0; c < ones; c++) bits[RawSpacing*c] = 1'b1;
    item = '0;
    item.desc.kind = SEG_DATA;
    item.desc.status = REC_DATA;
    item.desc.coding = CODING_RAW;
    item.desc.patch = KSC_PATCH_W'(number % 16);
    item.desc.distance = KSC_DIST_W'(Code);
    item.desc.round = KSC_ROUND_W'(number / 16);
    item.desc.round_index = KSC_ROUND_W'(number / 16);
    item.desc.length = KSC_LEN_W'(RawBytes);
    item.desc.raw_count = KSC_COUNT_W'(ones);
    for (int w = 0; w < RawWords; w++) begin
      item.first = (w == 0);
      item.last  = (w == RawWords - 1);
      item.bytes = 4'((w == RawWords - 1) ? RawBytes - 8 * w : 8);
      item.data  = bits[64*w+:64];
      send_word(item);
    end
  endtask

  task automatic send_erasure(int number);
    ksc_rx_payload_t item;
    item = '0;
    item.desc.kind = SEG_ERASURE;
    item.desc.status = REC_DROPPED;
    item.desc.patch = KSC_PATCH_W'(number % 16);
    item.desc.distance = KSC_DIST_W'(Code);
    item.desc.round = KSC_ROUND_W'(number / 16);
    item.desc.round_index = KSC_ROUND_W'(number / 16);
    item.first = 1'b1;
    item.last = 1'b1;
    send_word(item);
  endtask

  initial begin
    string coding;
    int codes;
    int segments;
    int erasures;
    int expected;
    int decoder;
    int front;
    int taken;
    if (!$value$plusargs("coding=%s", coding)) coding = "sparse";
    if (!$value$plusargs("codes=%d", codes)) codes = 8;
    if (!$value$plusargs("segments=%d", segments)) segments = 200;
    if (!$value$plusargs("erasures=%d", erasures)) erasures = 0;

    for (int p = 0; p < KSC_MAX_PATCHES; p++) begin
      map[p] = '0;
      map[p].enable = 1'b1;
      map[p].slot = KSC_SLOT_W'(p);
    end
    version = '0;
    version.old_valid = 1'b1;
    seg_valid = 1'b0;
    seg = '0;
    cycle_count = 0;
    closed = 0;
    u_clock.release_reset(4);
    @(posedge clk);

    // Specification's time per segment: the larger of the decoder time and
    // the cycles until the last word is in, plus the next head and reservation
    if (coding == "raw") begin
      // A RAW word goes in once the word before it is used up
      decoder = 0;
      front   = 2;
      for (int w = 0; w < RawWords; w++) begin
        int ones_in_word;
        ones_in_word = 0;
        for (int c = 0; c < codes; c++) ones_in_word += int'(RawSpacing * c / 64 == w);
        decoder += max_of(1, ceil_div(ones_in_word, Lanes));
        if (w < RawWords - 1) front += max_of(1, ceil_div(ones_in_word, Lanes));
      end
    end else begin
      decoder = max_of(1, ceil_div(codes, Lanes)) + 1;
      front   = max_of(1, ceil_div(ceil_div(FieldBits * codes, 8), 8)) + 1;
    end
    expected = segments * max_of(decoder, front) + erasures * 2;

    first_head = cycle_count;
    taken = 0;
    for (int s = 0; s < segments; s++) begin
      if (coding == "raw") send_raw(taken, codes);
      else send_sparse(taken, codes);
      taken++;
      if (s < erasures) begin
        send_erasure(taken);
        taken++;
      end
    end
    seg_valid <= 1'b0;
    repeat (100) @(posedge clk);

    $display("%0d segments (%0d ERASURE), decoder %0d and front end %0d cycles per segment", taken,
             erasures, decoder, front);
    $display("last cell %0d cycles after the first head, %0d by the specification",
             last_cell - first_head, expected);
    // The first segment's fill of the decoder and mapper and its last cell
    // come on top of the steady pace
    tb_check(closed == taken, $sformatf("%0d segments closed of %0d", closed, taken));
    tb_check(
        last_cell - first_head <= expected + 12, $sformatf(
        "last cell %0d cycles after the first head, over %0d", last_cell - first_head, expected + 12
        ));
    tb_finish();
  end

  // Cycle watchdog
  initial begin
    repeat (1_000_000) @(posedge clk);
    tb_error("time-out");
    tb_finish();
  end

endmodule
