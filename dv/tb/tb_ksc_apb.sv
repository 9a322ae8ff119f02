// APB4 requester: runs the register operations of the case in order and dumps each one
module tb_ksc_apb
  import tb_ksc_pkg::*;
  import tb_ksc_common_pkg::*;
#(
  // Run only the forwarding and LANE_ALLOW operations, for a transmit-only run
  parameter bit FORWARD_ONLY = 0
) (
  input  logic        clk_i,
  input  longint      cycle_i,
  output logic [11:0] paddr_o,
  output logic        psel_o,
  output logic        penable_o,
  output logic        pwrite_o,
  output logic [31:0] pwdata_o,
  output logic [3:0]  pstrb_o,
  output logic [2:0]  pprot_o,
  input  logic [31:0] prdata_i,
  input  logic        pready_i,
  input  logic        pslverr_i,
  output logic        write_valid_o,
  output logic [11:0] write_addr_o,
  output logic [31:0] write_data_o,
  output logic        done_o
);

  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_LANE_ALLOW = 12'h01C;
  localparam logic [11:0] FWD_FIRST = 12'h400;
  localparam logic [11:0] FWD_LAST = 12'h47F;
  localparam longint POLL_CYCLES = 8;
  localparam longint PREADY_LIMIT = 100000;

  typedef struct {
    longint      at;
    byte         op;
    logic [11:0] addr;
    logic [31:0] data;
    logic [31:0] mask;
    logic        err;
  } operation_t;

  typedef enum int {
    IDLE,
    SETUP,
    ACCESS,
    POLL_GAP,
    WAIT
  } phase_e;

  tb_ksc_case scenario;
  tb_apb_request_t request;
  operation_t plan[$];
  int         apb_fd;
  int         executed;
  int         left_out;
  int         probes;
  int         first_accesses;

  // Transfer in flight
  phase_e     phase;
  int         next_op;
  operation_t current;
  bit         probing;
  longint     started;
  longint     setup_cycle;
  longint     resume_at;
  longint     waited;
  longint     low_cycles;
  longint     first_low;
  longint     allowed_low;
  bit         reset_inside;

  assign paddr_o = request.addr;
  assign psel_o = request.sel;
  assign penable_o = request.enable;
  assign pwrite_o = request.write;
  assign pwdata_o = request.wdata;
  assign pstrb_o = request.strb;
  assign pprot_o = request.prot;

  initial begin
    request = apb_idle();
    write_valid_o = 1'b0;
    write_addr_o = '0;
    write_data_o = '0;
    done_o = 1'b0;
    executed = 0;
    left_out = 0;
    probes = 0;
    first_accesses = 0;
    phase = IDLE;
    next_op = 0;
    probing = 0;
    scenario = get_case();
    load_plan();
    apb_fd = $fopen(scenario.path("dump_apb.txt"), "w");
    if (apb_fd == 0) begin
      $fatal(1, "tb: can't write dump_apb.txt");
    end
  end

  function automatic void load_plan();
    int fd;
    int number;
    string line;
    string fields[$];
    string op;
    operation_t entry;
    logic [63:0] addr;
    logic [63:0] data;
    logic [63:0] mask;
    logic [63:0] err;

    fd = $fopen(scenario.path("apb.txt"), "r");
    if (fd == 0) begin
      $fatal(1, "tb: can't open %s", scenario.path("apb.txt"));
    end
    number = 0;
    while (tb_ksc_case::read_line(fd, line)) begin
      number++;
      split(line, fields);
      if (fields.size() != 6 || !parse_decimal(fields[0], entry.at) || fields[2].len() != 3
          || fields[3].len() != 8 || fields[4].len() != 8 || fields[5].len() != 1
          || !parse_hex(fields[2], addr) || !parse_hex(fields[3], data) || !parse_hex(fields[4], mask)
          || !parse_hex(fields[5], err)) begin
        $fatal(1, "tb: apb.txt:%0d can't be parsed: '%s'", number, line);
      end
      op = fields[1];
      entry.addr = addr[11:0];
      entry.data = data[31:0];
      entry.mask = mask[31:0];
      if (op.len() != 1 || !(op[0] inside {"W", "R", "P", "C", "D"}) || entry.at < 0 || !(err inside {0, 1})) begin
        $fatal(1, "tb: apb.txt:%0d has an unknown operation: '%s'", number, line);
      end
      entry.op = op[0];
      entry.err = err[0];
      plan.push_back(entry);
    end
    $fclose(fd);
  endfunction

  function automatic bit served(operation_t entry);
    if (!FORWARD_ONLY) begin
      return 1;
    end
    return (entry.addr >= FWD_FIRST && entry.addr <= FWD_LAST)
        || (entry.addr == REG_LANE_ALLOW && entry.op == "W");
  endfunction

  // May the setup phase go out in the next cycle
  function automatic bit may_start(operation_t entry, longint cycle);
    if (scenario.rx_down(cycle + 1)) begin
      return 0;
    end
    if (entry.at == 0) begin
      return 1;
    end
    if (entry.at <= scenario.strobes) begin
      return scenario.strobes_by(cycle) >= entry.at;
    end
    return cycle + 1 >= scenario.end_cycle;
  endfunction

  // Setup phase in the next cycle
  function automatic void begin_transfer(longint cycle);
    setup_cycle = cycle + 1;
    waited = 0;
    low_cycles = 0;
    first_low = 0;
    reset_inside = 0;

    // A setup phase that the completer could not see, in reset, costs one wait state
    allowed_low = scenario.rx_down(setup_cycle) ? 1 : 0;
    request <= apb_setup(current.op == "W", current.addr, current.data, 4'hF);
    phase = SETUP;
  endfunction

  function automatic void start_next(longint cycle);
    while (next_op < plan.size() && !served(plan[next_op])) begin
      left_out++;
      next_op++;
    end
    if (next_op < plan.size() && may_start(plan[next_op], cycle)) begin
      current = plan[next_op];
      next_op++;
      probing = 0;
      started = cycle + 1;
      if (current.op == "D") begin
        resume_at = cycle + 1 + longint'(current.data);
        phase = WAIT;
      end else begin
        begin_transfer(cycle);
      end
    end else if (!FORWARD_ONLY && scenario.rx_first(cycle + 1)) begin
      // Nothing is due in the first cycle after a receive reset, so a read of ID goes there
      current = '{at: 0, op: "R", addr: REG_ID, data: TB_ID_VALUE, mask: '1, err: 1'b0};
      probing = 1;
      probes++;
      started = cycle + 1;
      begin_transfer(cycle);
    end else if (next_op >= plan.size()) begin
      done_o <= 1'b1;
    end
  endfunction

  function automatic bit read_matches(logic [31:0] rdata);
    return (rdata & current.mask) === (current.data & current.mask);
  endfunction

  // Access phase answered in this cycle
  function automatic void complete(longint cycle, logic [31:0] rdata, logic err);
    bit write;
    write = current.op == "W";
    request <= apb_idle();
    phase = IDLE;

    if (reset_inside) begin
      allowed_low = 1;
    end
    if (low_cycles > allowed_low) begin
      fail($sformatf("cycle %0d: pready_o was low in %0d cycles of an access phase to %03h from cycle %0d, %0d allowed",
                     cycle, low_cycles, current.addr, first_low, allowed_low));
    end
    if (scenario.rx_first(setup_cycle) && cycle != setup_cycle + 1) begin
      fail($sformatf("cycle %0d: the transfer set up in the first cycle after the receive reset ended late",
                     cycle));
    end
    if ($isunknown(err) || (!write && $isunknown(rdata))) begin
      fail($sformatf("cycle %0d: unknown bits in the answer from %03h", cycle, current.addr));
    end
    if (write && err === 1'b0) begin
      write_valid_o <= 1'b1;
      write_addr_o <= current.addr;
      write_data_o <= current.data;
    end

    // A poll reads again every POLL_CYCLES cycles
    if (current.op == "P" && !read_matches(rdata) && cycle - started < scenario.poll_timeout) begin
      resume_at = setup_cycle + POLL_CYCLES;
      phase = POLL_GAP;
      return;
    end

    if (probing) begin
      if (rdata !== TB_ID_VALUE || err !== 1'b0) begin
        fail($sformatf("cycle %0d: ID reads %08h with pslverr %b right after the receive reset", cycle,
                       rdata, err));
      end
      return;
    end
    if (current.op == "P" && !read_matches(rdata)) begin
      fail($sformatf("cycle %0d: poll of %03h timed out with %08h, waiting for %08h under mask %08h", cycle,
                     current.addr, rdata, current.data, current.mask));
    end
    if (current.op == "R" && !read_matches(rdata)) begin
      fail($sformatf("cycle %0d: read of %03h gives %08h, expected %08h under mask %08h", cycle, current.addr,
                     rdata, current.data, current.mask));
    end
    if (current.op != "C" && err !== current.err) begin
      fail($sformatf("cycle %0d: %s %03h answered pslverr %b, expected %b", cycle, string'(current.op),
                     current.addr, err, current.err));
    end
    if (current.at == 0 && cycle >= scenario.first_strobe) begin
      fail($sformatf("cycle %0d: set-up operation %s %03h ended after the first strobe at %0d", cycle,
                     string'(current.op), current.addr, scenario.first_strobe));
    end
    $fwrite(apb_fd, "%0d %s %03h %08h %08h %0h\n", cycle, string'(current.op), current.addr, current.data,
            write ? 32'h0 : rdata, err);
    executed++;
  endfunction

  always @(posedge clk_i) begin
    longint cycle;
    cycle = cycle_i;
    write_valid_o <= 1'b0;

    // First cycle after a receive reset
    if (!FORWARD_ONLY && scenario.rx_first(cycle)) begin
      if (request.sel === 1'b1) begin
        first_accesses++;
      end else begin
        fail($sformatf("cycle %0d: no transfer on the bus in the first cycle after the receive reset", cycle));
      end
    end

    case (phase)
      SETUP: begin
        request <= apb_access(request);
        phase = ACCESS;
      end
      ACCESS: begin
        if ($isunknown(pready_i)) begin
          fail($sformatf("cycle %0d: pready_o is unknown in an access phase", cycle));
        end
        if (pready_i === 1'b1) begin
          if (scenario.rx_down(cycle)) begin
            fail($sformatf("cycle %0d: pready_o is high while the receiver is in reset", cycle));
          end
          complete(cycle, prdata_i, pslverr_i);
        end else begin
          if (scenario.rx_down(cycle)) begin
            reset_inside = 1;
          end else begin
            if (low_cycles == 0) begin
              first_low = cycle;
            end
            low_cycles++;
          end
          waited++;
          if (waited > PREADY_LIMIT) begin
            fail($sformatf("cycle %0d: pready_o never came for %03h", cycle, current.addr));
            request <= apb_idle();
            phase = IDLE;
          end
        end
      end
      default: ;
    endcase

    // A wait leaves the bus idle, which the first cycle after a receive reset does not allow
    if (phase == WAIT && !FORWARD_ONLY && scenario.rx_first(cycle + 1)) begin
      fail($sformatf("cycle %0d: a wait of the APB list spans a receive reset", cycle));
    end
    if (phase == WAIT && cycle + 1 >= resume_at) begin
      $fwrite(apb_fd, "%0d D 000 %08h 00000000 0\n", cycle, current.data);
      executed++;
      phase = IDLE;
    end

    // A poll that waits across a receive reset reads again in its first cycle
    if (phase == POLL_GAP && (cycle + 1 >= resume_at || (!FORWARD_ONLY && scenario.rx_first(cycle + 1)))) begin
      begin_transfer(cycle);
    end
    if (phase == IDLE) begin
      start_next(cycle);
    end
  end

  final begin
    $fclose(apb_fd);
    $display("tb: APB: %0d of %0d operations run, %0d left out in a transmit-only run, %0d first-cycle reads",
             executed, plan.size(), left_out, probes);
    $display("tb: APB: %0d transfers on the bus in the first cycle after a receive reset", first_accesses);
  end

endmodule
