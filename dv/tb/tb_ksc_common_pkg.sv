// Shared testbench references: the link codes by long division, a reader of link segments, the
// APB requester's phases, the seeds of random processes and the error count of a unit testbench
package tb_ksc_common_pkg;

  typedef byte unsigned tb_byte_queue_t[$];

  // Header CRC-7, x^7 + x^3 + 1, over the 33 header bits
  function automatic logic [6:0] ref_crc7(input logic [32:0] fields);
    logic [39:0] dividend;
    dividend = {fields, 7'b0};
    for (int i = 39; i >= 7; i--) begin
      if (dividend[i]) dividend[i-:8] = dividend[i-:8] ^ 8'b1000_1001;
    end
    return dividend[6:0];
  endfunction

  // Marker and return-lane CRC-8, x^8 + x^2 + x + 1, most significant bit first, zero start
  function automatic logic [7:0] ref_crc8(input byte unsigned message[$]);
    logic [8:0] window;
    window = '0;
    foreach (message[n]) begin
      for (int i = 7; i >= 0; i--) begin
        window = {window[7:0], message[n][i]};
        if (window[8]) window = window ^ 9'h107;
      end
    end
    for (int i = 0; i < 8; i++) begin
      window = {window[7:0], 1'b0};
      if (window[8]) window = window ^ 9'h107;
    end
    return window[7:0];
  endfunction

  // Segment CRC-32 as zlib computes it, written from the IEEE 802.3 definition. Each byte goes
  // in least significant bit first and the remainder is reversed on the way out.
  function automatic logic [31:0] ref_crc32(input byte unsigned message[$]);
    logic [31:0] remainder;
    logic [31:0] reversed;
    remainder = 32'hFFFF_FFFF;
    foreach (message[n]) begin
      for (int i = 0; i < 8; i++) begin
        logic top;
        top = remainder[31] ^ message[n][i];
        remainder = {remainder[30:0], 1'b0};
        if (top) remainder = remainder ^ 32'h04C1_1DB7;
      end
    end
    for (int i = 0; i < 32; i++) reversed[i] = remainder[31-i];
    return ~reversed;
  endfunction

  // Segments read back from the bytes of a link. Idle bytes between segments
  // are skipped, and the length in a header that passes its CRC-7 gives the
  // segment's last byte.
  localparam int unsigned TB_SEGMENT_HEADER_BYTES = 5;
  localparam int unsigned TB_SEGMENT_CRC_BYTES = 4;

  typedef enum {
    TB_READ_NONE,
    TB_READ_START,
    TB_READ_HEADER,
    TB_READ_BAD_HEADER,
    TB_READ_DONE
  } tb_read_event_e;

  class tb_segment_reader;
    byte unsigned bytes[$];
    // Whole length once the header is in, 0 before
    int unsigned total;
    bit active;

    function void clear();
      active = 1'b0;
    endfunction

    function logic [39:0] header();
      return {bytes[0], bytes[1], bytes[2], bytes[3], bytes[4]};
    endfunction

    function tb_byte_queue_t payload();
      return bytes[TB_SEGMENT_HEADER_BYTES:total-TB_SEGMENT_CRC_BYTES-1];
    endfunction

    // CRC-32 over header and payload against the last four bytes
    function bit crc_ok();
      logic [31:0] crc;
      crc = {bytes[total-1], bytes[total-2], bytes[total-3], bytes[total-4]};
      return ref_crc32(bytes[0:total-TB_SEGMENT_CRC_BYTES-1]) == crc;
    endfunction

    function tb_read_event_e push(input byte unsigned value);
      tb_read_event_e result;
      logic [39:0] fields;
      result = TB_READ_NONE;
      if (!active) begin
        if (value == 8'hFF) return TB_READ_NONE;
        active = 1'b1;
        bytes  = {};
        total  = 0;
        result = TB_READ_START;
      end
      bytes.push_back(value);
      if (bytes.size() == TB_SEGMENT_HEADER_BYTES) begin
        fields = header();
        if (ref_crc7(fields[39:7]) != fields[6:0]) begin
          active = 1'b0;
          return TB_READ_BAD_HEADER;
        end
        total  = TB_SEGMENT_HEADER_BYTES + TB_SEGMENT_CRC_BYTES + fields[13:7];
        result = TB_READ_HEADER;
      end
      if (total != 0 && bytes.size() == total) begin
        active = 1'b0;
        result = TB_READ_DONE;
      end
      return result;
    endfunction
  endclass

  // APB4 requester signals and responder answers
  typedef struct packed {
    logic [11:0] addr;
    logic        sel;
    logic        enable;
    logic        write;
    logic [31:0] wdata;
    logic [3:0]  strb;
    logic [2:0]  prot;
  } tb_apb_request_t;

  typedef struct packed {
    logic [31:0] rdata;
    logic        ready;
    logic        slverr;
  } tb_apb_response_t;

  function automatic tb_apb_request_t apb_idle();
    return '0;
  endfunction

  // First cycle of a transfer: select without enable
  function automatic tb_apb_request_t apb_setup(input bit write, input logic [11:0] addr,
                                                input logic [31:0] data, input logic [3:0] strb);
    tb_apb_request_t request;
    request = '0;
    request.sel = 1'b1;
    request.write = write;
    request.addr = addr;
    request.wdata = data;
    request.strb = strb;
    return request;
  endfunction

  // Access phase: the same transfer with enable, held until ready
  function automatic tb_apb_request_t apb_access(input tb_apb_request_t setup);
    tb_apb_request_t request;
    request = setup;
    request.enable = 1'b1;
    return request;
  endfunction

  // Wait limit of an access phase that waits for PREADY as long as it takes
  localparam int unsigned TB_APB_NO_LIMIT = 32'hFFFF_FFFF;

  // Test seed, which the runner passes as +seed=
  function automatic int unsigned tb_seed();
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) $fatal(1, "tb: no +seed= given");
    return seed;
  endfunction

  // Every process that draws calls this first with its own fixed number, so that its draws
  // depend on the test seed and that number alone and not on the order the processes start in
  function automatic void tb_seed_process(input int unsigned number);
    process::self().srandom(int'(tb_seed() + 32'h0001_0000 * number));
  endfunction

  // Checks of a unit testbench, the failed ones and its closing lines
  int tb_checks = 0;
  int tb_errors = 0;

  function automatic void tb_check(input bit ok, input string what);
    tb_checks++;
    if (!ok) begin
      tb_errors++;
      $display("ERROR %0t: %s", $time, what);
    end
  endfunction

  // A fault that the testbench's own monitors found, counted as a failed check
  function automatic void tb_error(input string what);
    tb_check(1'b0, what);
  endfunction

  // A failed run also ends with a non-zero exit status, so that a runner
  // that reads only the status sees it
  function automatic void tb_finish();
    $display("tb: %0d checks, %0d failed", tb_checks, tb_errors);
    if (tb_errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED with %0d errors", tb_errors);
      $fatal(1, "tb: %0d checks failed", tb_errors);
    end
  endfunction

endpackage
