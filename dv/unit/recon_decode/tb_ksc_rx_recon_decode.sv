// Reconstruction decoder test: payloads from the testbench's own encoder and
// random bytes, checked against a reference decoder written from the
// interface specification, "Payload codings"
`timescale 1ns / 1ps

module tb_ksc_rx_recon_decode;

  import ksc_pkg::*;

  parameter int unsigned IndexPerCycle = 2;

  localparam int unsigned Lanes = IndexPerCycle;

  logic clk;
  logic rst_n;
  logic start;
  logic [2:0] coding;
  logic [KSC_DIST_W-1:0] code;
  logic word_valid;
  logic word_ready;
  logic [KSC_WORD_W-1:0] word;
  logic [3:0] word_bytes;
  logic word_last;
  logic [Lanes-1:0] index_valid;
  logic [Lanes-1:0][KSC_STAB_W-1:0] index;
  logic done;

  ksc_rx_recon_decode #(
      .IndexPerCycle(IndexPerCycle)
  ) dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .start_i      (start),
      .coding_i     (coding),
      .code_i       (code),
      .word_valid_i (word_valid),
      .word_ready_o (word_ready),
      .word_i       (word),
      .word_bits_i  (KSC_WORD_BITS_W'({word_bytes, 3'b000})),
      .word_last_i  (word_last),
      .index_valid_o(index_valid),
      .index_o      (index),
      .done_o       (done)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  int errors;

  function automatic void fail(string text);
    errors++;
    $error("%s", text);
  endfunction

  // ---------------------------------------------------------------------------
  // Sizes and codings
  // ---------------------------------------------------------------------------

  function automatic int stabilizers(int distance_code);
    return (2 * distance_code + 1) * (2 * distance_code + 1) - 1;
  endfunction

  function automatic int index_bits(int distance_code);
    int width;
    width = 0;
    while ((1 << width) < stabilizers(
        distance_code
    )) begin
      width++;
    end
    return width;
  endfunction

  function automatic int raw_bytes(int distance_code);
    return (stabilizers(distance_code) + 7) / 8;
  endfunction

  typedef int index_list_t[$];
  typedef bit bit_list_t[$];
  typedef byte unsigned byte_list_t[$];

  function automatic void push_field(ref bit_list_t stream, input int value, input int width);
    for (int b = 0; b < width; b++) begin
      stream.push_back(bit'((value >> b) & 1));
    end
  endfunction

  function automatic byte_list_t to_bytes(bit_list_t stream);
    byte_list_t payload;
    for (int b = 0; b < stream.size(); b += 8) begin
      byte unsigned value;
      value = 0;
      for (int i = 0; i < 8; i++) begin
        value[i] = stream[b+i];
      end
      payload.push_back(value);
    end
    return payload;
  endfunction

  function automatic bit stream_bit(byte_list_t payload, int position);
    return payload[position/8][position%8];
  endfunction

  // Encoder
  function automatic byte_list_t encode(int coding_value, int distance_code, index_list_t indices);
    bit_list_t stream;
    int n;
    int previous;
    n = stabilizers(distance_code);
    if (coding_value == CODING_RAW) begin
      for (int i = 0; i < n; i++) begin
        stream.push_back(1'b0);
      end
      foreach (indices[i]) begin
        stream[indices[i]] = 1'b1;
      end
      while (stream.size() % 8 != 0) begin
        stream.push_back(1'b0);
      end
    end else if (coding_value == CODING_SPARSE) begin
      foreach (indices[i]) begin
        push_field(stream, indices[i], index_bits(distance_code));
      end
      while (stream.size() % 8 != 0) begin
        stream.push_back(1'b0);
      end
    end else begin
      previous = -1;
      foreach (indices[i]) begin
        int gap;
        gap = indices[i] - previous - 1;
        for (int one = 0; one < (gap >> coding_value); one++) begin
          stream.push_back(1'b1);
        end
        stream.push_back(1'b0);
        push_field(stream, gap, coding_value);
        previous = indices[i];
      end
      while (stream.size() % 8 != 0) begin
        stream.push_back(1'b1);
      end
    end
    return to_bytes(stream);
  endfunction

  // Reference decoder. Beyond the coding rules, an index at or above n stops
  // SPARSE and RICE as well.
  function automatic index_list_t decode(int coding_value, int distance_code, byte_list_t payload);
    index_list_t indices;
    int n;
    int total;
    int position;
    int previous;
    n = stabilizers(distance_code);
    total = 8 * payload.size();
    position = 0;
    previous = -1;
    if (coding_value == CODING_RAW) begin
      for (int i = 0; i < total; i++) begin
        if (stream_bit(payload, i)) begin
          indices.push_back(i);
        end
      end
    end else if (coding_value == CODING_SPARSE) begin
      while (position + index_bits(
          distance_code
      ) <= total) begin
        int field;
        field = 0;
        for (int b = 0; b < index_bits(distance_code); b++) begin
          field |= int'(stream_bit(payload, position + b)) << b;
        end
        position += index_bits(distance_code);
        if (field <= previous || field >= n) begin
          break;
        end
        indices.push_back(field);
        previous = field;
      end
    end else begin
      forever begin
        int ones;
        int low;
        int next_index;
        ones = 0;
        while (position < total && stream_bit(
            payload, position
        )) begin
          ones++;
          position++;
        end
        if (position >= total) begin
          break;
        end
        position++;
        if (position + coding_value > total) begin
          break;
        end
        low = 0;
        for (int b = 0; b < coding_value; b++) begin
          low |= int'(stream_bit(payload, position + b)) << b;
        end
        position += coding_value;
        next_index = previous + 1 + ((ones << coding_value) | low);
        if (next_index >= n) begin
          break;
        end
        indices.push_back(next_index);
        previous = next_index;
      end
    end
    return indices;
  endfunction

  // ---------------------------------------------------------------------------
  // Segments
  // ---------------------------------------------------------------------------

  int segment_count;
  int stall_percent;
  int short_percent;
  int first_percent;
  int overlap_percent;
  int fixed_code;
  int fixed_coding;
  int fixed_density;
  string fixed_payload;

  const int Densities[8] = '{0, 10, 40, 100, 200, 350, 500, 800};

  typedef struct {
    int coding;
    int distance_code;
    byte_list_t payload;
    index_list_t expected;
    bit clean;
  } segment_t;

  function automatic index_list_t random_set(int distance_code, int density);
    index_list_t indices;
    for (int i = 0; i < stabilizers(distance_code); i++) begin
      if (($urandom % 1000) < density) begin
        indices.push_back(i);
      end
    end
    return indices;
  endfunction

  function automatic string bytes_text(byte_list_t payload);
    string text;
    text = "";
    foreach (payload[i]) begin
      text = $sformatf("%s %02x", text, payload[i]);
    end
    return text;
  endfunction

  function automatic string list_text(index_list_t indices);
    string text;
    text = "";
    foreach (indices[i]) begin
      text = $sformatf("%s %0d", text, indices[i]);
    end
    return text;
  endfunction

  // Every distance and coding in turn. SPARSE and RICE also get random bytes
  // and cut streams, which exercise the stop rules.
  function automatic segment_t make_segment(int number);
    segment_t segment;
    index_list_t indices;
    int density;
    int variant;
    segment.distance_code = (fixed_code > 0) ? fixed_code : 1 + number % 12;
    segment.coding = (fixed_coding >= 0) ? fixed_coding : (number / 12) % 7;
    density = (fixed_density >= 0) ? fixed_density : Densities[$urandom%8];
    variant = (fixed_density >= 0 || segment.coding == CODING_RAW) ? 0 : $urandom % 10;
    indices = random_set(segment.distance_code, density);
    // A payload given in hexadecimal replays a failing case
    if (fixed_payload.len() > 0) begin
      for (int b = 0; b + 1 < fixed_payload.len(); b += 2) begin
        segment.payload.push_back(8'(fixed_payload.substr(b, b + 1).atohex()));
      end
      segment.expected = decode(segment.coding, segment.distance_code, segment.payload);
      segment.clean = 1'b1;
      return segment;
    end
    // A few defects far apart give unary runs longer than the window
    if (variant == 3) begin
      indices = random_set(segment.distance_code, 5);
    end
    segment.clean = (variant == 0 || variant > 2);
    if (segment.clean) begin
      segment.payload = encode(segment.coding, segment.distance_code, indices);
      // The header check allows no SPARSE or RICE payload over the RAW bytes
      while (segment.payload.size() > raw_bytes(
          segment.distance_code
      )) begin
        indices.delete($urandom % indices.size());
        segment.payload = encode(segment.coding, segment.distance_code, indices);
      end
      segment.expected = decode(segment.coding, segment.distance_code, segment.payload);
      if (segment.expected != indices) begin
        fail($sformatf(
             "encoder and reference decoder disagree, coding %0d code %0d: set%s, decoded%s",
             segment.coding,
             segment.distance_code,
             list_text(
                 indices
             ),
             list_text(
                 segment.expected
             )
             ));
      end
    end else if (variant == 1) begin
      int length;
      length = $urandom % (raw_bytes(segment.distance_code) + 1);
      for (int b = 0; b < length; b++) begin
        segment.payload.push_back(8'($urandom));
      end
    end else begin
      segment.payload = encode(segment.coding, segment.distance_code, indices);
      while (segment.payload.size() > raw_bytes(
          segment.distance_code
      )) begin
        void'(segment.payload.pop_back());
      end
      if (segment.payload.size() > 0) begin
        segment.payload = segment.payload[0:$urandom%segment.payload.size()];
      end
    end
    segment.expected = decode(segment.coding, segment.distance_code, segment.payload);
    return segment;
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus and checks
  // ---------------------------------------------------------------------------

  localparam int unsigned WatchdogCycles = 4000;

  int indices_seen;
  int busy_cycles;
  int coding_indices[7];
  int coding_cycles[7];
  int coding_segments[7];
  int lane_busy[Lanes+1];
  int link_cycles;
  bit pace_check;
  bit rate_check;
  int rate_segments;

  // A segment is a 5-byte header, its payload and a 4-byte CRC-32, and two
  // lanes bring two bytes a cycle
  localparam int unsigned SegmentOverheadBytes = 9;

  // Word side: one segment's payload at a time
  byte_list_t drive_payload;
  int drive_coding;
  int drive_offset;
  bit drive_all_sent;
  bit drive_taken;

  // 1 to 8 valid bytes a word, junk above them. RAW words are full but for
  // the last, as the segment buffer sends them.
  function automatic void present_word();
    int bytes;
    if (drive_coding != CODING_RAW && ($urandom % 100) < short_percent) begin
      bytes = 1 + $urandom % 8;
    end else begin
      bytes = 8;
    end
    if (bytes > drive_payload.size() - drive_offset) begin
      bytes = drive_payload.size() - drive_offset;
    end
    word = {$urandom, $urandom};
    for (int b = 0; b < bytes; b++) begin
      word[8*b+:8] = drive_payload[drive_offset+b];
    end
    word_bytes = 4'(bytes);
    word_last  = (drive_offset + bytes == drive_payload.size());
    word_valid = 1'b1;
  endfunction

  // Raises the start, sometimes with the first word
  function automatic void begin_segment(segment_t segment);
    drive_payload = segment.payload;
    drive_coding = segment.coding;
    drive_offset = 0;
    drive_all_sent = 1'b0;
    start = 1'b1;
    coding = 3'(segment.coding);
    code = KSC_DIST_W'(segment.distance_code);
    if (($urandom % 100) < first_percent) begin
      present_word();
    end
  endfunction

  // Outputs are sampled at the edge, before the registers move
  task automatic sample_edge(ref index_list_t seen, output bit done_seen);
    @(posedge clk);
    drive_taken = word_valid && word_ready;
    if (drive_taken) begin
      drive_offset += int'(word_bytes);
      drive_all_sent = word_last;
    end
    for (int lane = 0; lane < Lanes; lane++) begin
      if (index_valid[lane]) begin
        seen.push_back(int'(index[lane]));
      end
    end
    lane_busy[$countones(index_valid)]++;
    done_seen = done;
  endtask

  // Cycles of a clean segment that starts with its first word in the done
  // cycle of the one before, by the decode rate of the specification, or -1
  // where a RICE code is longer than 8 bits
  function automatic int expected_cycles(segment_t segment);
    int previous;
    int cycles;
    int codes;
    int fields;
    if (segment.coding == CODING_RAW) begin
      cycles = 0;
      for (int w = 0; w < (segment.payload.size() + 7) / 8; w++) begin
        int set_bits;
        set_bits = 0;
        foreach (segment.expected[i]) begin
          set_bits += (segment.expected[i] / 64 == w);
        end
        cycles += (set_bits <= Lanes) ? 1 : (set_bits + Lanes - 1) / Lanes;
      end
      return cycles;
    end
    if (segment.coding != CODING_SPARSE) begin
      previous = -1;
      foreach (segment.expected[i]) begin
        int gap;
        gap = segment.expected[i] - previous - 1;
        if ((gap >> segment.coding) + 1 + segment.coding > 8) begin
          return -1;
        end
        previous = segment.expected[i];
      end
    end
    codes  = segment.expected.size();
    fields = codes;
    // Zero padding that holds a whole field is read as one more field. Where
    // a whole field is left behind that cycle's fields, the stop takes one
    // cycle more.
    if (segment.coding == CODING_SPARSE) begin
      fields = 8 * segment.payload.size() / index_bits(segment.distance_code);
      codes  = (fields > codes) ? codes + 1 : codes;
    end
    cycles = (codes + Lanes - 1) / Lanes;
    cycles = (cycles < 1) ? 1 : cycles;
    return cycles + 1 + ((fields > Lanes * cycles) ? 1 : 0);
  endfunction

  // Runs one segment from its start to its done. The next segment sometimes
  // starts in the done cycle, so the task returns with start still raised.
  task automatic run_segment(segment_t segment, segment_t following, bit has_following);
    index_list_t seen;
    int cycles;
    bit done_seen;
    bit finished;
    bit started_early;

    cycles = 0;
    started_early = start && word_valid;
    if (!start) begin
      @(negedge clk);
      begin_segment(segment);
      sample_edge(seen, done_seen);
      cycles++;
    end

    finished = 1'b0;
    while (!finished) begin
      @(negedge clk);
      start = 1'b0;
      if (drive_taken) begin
        word_valid = 1'b0;
      end
      if (!word_valid && !drive_all_sent && ($urandom % 100) >= stall_percent) begin
        present_word();
      end
      if (done) begin
        if (!drive_all_sent || word_valid) begin
          fail($sformatf(
               "done before the last word, coding %0d code %0d",
               segment.coding,
               segment.distance_code
               ));
        end
        if (has_following && ($urandom % 100) < overlap_percent) begin
          begin_segment(following);
        end
      end

      sample_edge(seen, done_seen);
      cycles++;
      finished = done_seen;
      if (cycles > WatchdogCycles) begin
        fail($sformatf(
             "watchdog: no done after %0d cycles, coding %0d code %0d",
             cycles,
             segment.coding,
             segment.distance_code
             ));
        finished = 1'b1;
      end
    end

    if (rate_check && started_early && segment.clean && expected_cycles(segment) >= 0) begin
      rate_segments++;
      if (cycles != expected_cycles(segment)) begin
        fail($sformatf(
             "coding %0d code %0d, payload%s: %0d cycles, the decode rate gives %0d",
             segment.coding,
             segment.distance_code,
             bytes_text(
                 segment.payload
             ),
             cycles,
             expected_cycles(
                 segment
             )
             ));
      end
    end
    if (seen != segment.expected) begin
      fail($sformatf(
           "coding %0d code %0d, payload%s: expected%s, seen%s",
           segment.coding,
           segment.distance_code,
           bytes_text(
               segment.payload
           ),
           list_text(
               segment.expected
           ),
           list_text(
               seen
           )
           ));
    end
    indices_seen += seen.size();
    busy_cycles += cycles;
    coding_indices[segment.coding] += seen.size();
    coding_cycles[segment.coding] += cycles;
    coding_segments[segment.coding]++;
    link_cycles += (segment.payload.size() + SegmentOverheadBytes + 1) / 2;
  endtask

  // No index outside a segment, and lanes fill from lane 0
  bit in_segment;

  always @(posedge clk) begin
    if (rst_n) begin
      if (start) begin
        in_segment <= 1'b1;
      end else if (done) begin
        in_segment <= 1'b0;
      end
      if (!in_segment && !start && (index_valid != '0 || done)) begin
        fail("index or done outside a segment");
      end
    end
  end

  initial begin
    segment_t current;
    segment_t following;
    errors = 0;
    drive_taken = 1'b0;
    in_segment = 1'b0;
    if (!$value$plusargs("segments=%d", segment_count)) segment_count = 2000;
    if (!$value$plusargs("stall=%d", stall_percent)) stall_percent = 0;
    if (!$value$plusargs("short=%d", short_percent)) short_percent = 0;
    if (!$value$plusargs("first=%d", first_percent)) first_percent = 50;
    if (!$value$plusargs("overlap=%d", overlap_percent)) overlap_percent = 50;
    if (!$value$plusargs("code=%d", fixed_code)) fixed_code = 0;
    if (!$value$plusargs("coding=%d", fixed_coding)) fixed_coding = -1;
    if (!$value$plusargs("density=%d", fixed_density)) fixed_density = -1;
    if (!$value$plusargs("payload=%s", fixed_payload)) fixed_payload = "";
    pace_check = $test$plusargs("pace");
    rate_check = $test$plusargs("rate");
    tb_ksc_common_pkg::tb_seed_process(0);

    rst_n = 1'b0;
    start = 1'b0;
    coding = '0;
    code = '0;
    word_valid = 1'b0;
    word = '0;
    word_bytes = '0;
    word_last = 1'b0;
    repeat (4) @(posedge clk);
    #0.5 rst_n = 1'b1;
    repeat (2) @(posedge clk);

    following = make_segment(0);
    for (int number = 0; number < segment_count; number++) begin
      current = following;
      if (number + 1 < segment_count) begin
        following = make_segment(number + 1);
      end
      run_segment(current, following, number + 1 < segment_count);
    end
    repeat (4) @(posedge clk);

    $display("decoder with %0d lanes: %0d segments, %0d indices in %0d cycles", Lanes,
             segment_count, indices_seen, busy_cycles);
    for (int c = 0; c < 7; c++) begin
      if (coding_segments[c] > 0) begin
        $display("  coding %0d: %0d segments, %0d indices in %0d cycles, %0.2f indices per cycle",
                 c, coding_segments[c], coding_indices[c], coding_cycles[c],
                 real'(coding_indices[c]) / real'(coding_cycles[c]));
      end
    end
    for (int count = 0; count <= Lanes; count++) begin
      $display("  cycles with %0d indices: %0d", count, lane_busy[count]);
    end
    $display("  the same segments take %0d cycles on two lanes, the decoder %0d cycles (%0.3f)",
             link_cycles, busy_cycles, real'(busy_cycles) / real'(link_cycles));
    if (rate_check) begin
      $display("  %0d segments took exactly the cycles of the decode rate", rate_segments);
      if (rate_segments == 0) begin
        fail("no segment for the decode rate check");
      end
    end
    if (pace_check && busy_cycles > link_cycles) begin
      fail($sformatf(
           "decoder slower than two lanes: %0d cycles against %0d", busy_cycles, link_cycles));
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED (%0d errors)", errors);
    end
    $finish;
  end

endmodule
