// APB4 requester: runs the register operations of the case in order and dumps each one
module tb_ksc_apb
  import tb_ksc_pkg::*;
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
  localparam int unsigned POLL_CYCLES = 8;
  localparam longint PREADY_LIMIT = 100000;

  typedef struct {
    longint      at;
    byte         op;
    logic [11:0] addr;
    logic [31:0] data;
    logic [31:0] mask;
    logic        err;
  } operation_t;

  tb_ksc_case scenario;
  operation_t plan[$];
  int         apb_fd;
  int         executed;
  int         left_out;
  int         probes;

  initial begin
    psel_o = 1'b0;
    penable_o = 1'b0;
    pwrite_o = 1'b0;
    paddr_o = '0;
    pwdata_o = '0;
    pstrb_o = '1;
    pprot_o = '0;
    write_valid_o = 1'b0;
    write_addr_o = '0;
    write_data_o = '0;
    done_o = 1'b0;
    executed = 0;
    left_out = 0;
    probes = 0;
    scenario = get_case();
    load_plan();
    apb_fd = $fopen(scenario.path("dump_apb.txt"), "w");
    if (apb_fd == 0) begin
      $fatal(1, "tb: can't write dump_apb.txt");
    end
    run();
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
      if (op.len() != 1 || !(op[0] inside {"W", "R", "P", "C"}) || entry.at < 0 || !(err inside {0, 1})) begin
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

  task automatic next_cycle();
    @(posedge clk_i);
    write_valid_o <= 1'b0;
  endtask

  // One transfer; called at a rising edge, returns at the edge that completes it
  task automatic transfer(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                          output logic [31:0] rdata, output logic err, output longint done_cycle);
    longint waited;
    longint low_cycles;
    longint first_low;
    longint allowed_low;
    bit reset_inside;
    low_cycles = 0;
    first_low = 0;
    reset_inside = 0;

    // A setup phase that the completer could not see, in reset, costs one wait state
    allowed_low = scenario.rx_down(cycle_i + 1) ? 1 : 0;
    psel_o <= 1'b1;
    penable_o <= 1'b0;
    pwrite_o <= write;
    paddr_o <= addr;
    pwdata_o <= wdata;
    next_cycle();
    penable_o <= 1'b1;
    waited = 0;
    forever begin
      next_cycle();
      if ($isunknown(pready_i)) begin
        fail($sformatf("cycle %0d: pready_o is unknown in an access phase", cycle_i));
      end
      if (pready_i === 1'b1) begin
        if (scenario.rx_down(cycle_i)) begin
          fail($sformatf("cycle %0d: pready_o is high while the receiver is in reset", cycle_i));
        end
        break;
      end
      if (!scenario.rx_down(cycle_i)) begin
        if (low_cycles == 0) begin
          first_low = cycle_i;
        end
        low_cycles++;
      end else begin
        reset_inside = 1;
      end
      waited++;
      if (waited > PREADY_LIMIT) begin
        fail($sformatf("cycle %0d: pready_o never came for %03h", cycle_i, addr));
        break;
      end
    end
    if (reset_inside) begin
      allowed_low = 1;
    end
    if (low_cycles > allowed_low) begin
      fail($sformatf("cycle %0d: pready_o was low in %0d cycles of an access phase to %03h from cycle %0d, %0d allowed",
                     cycle_i, low_cycles, addr, first_low, allowed_low));
    end
    rdata = prdata_i;
    err = pslverr_i;
    done_cycle = cycle_i;
    if ($isunknown(pslverr_i) || (!write && $isunknown(prdata_i))) begin
      fail($sformatf("cycle %0d: unknown bits in the answer from %03h", cycle_i, addr));
    end
    psel_o <= 1'b0;
    penable_o <= 1'b0;
    if (write && pslverr_i === 1'b0) begin
      write_valid_o <= 1'b1;
      write_addr_o <= addr;
      write_data_o <= wdata;
    end
  endtask


  // A transfer whose setup phase is in the first cycle after a receive reset completes in the next
  task automatic probe();
    logic [31:0] rdata;
    logic err;
    longint done_cycle;
    probes++;
    transfer(0, REG_ID, '0, rdata, err, done_cycle);
    if (!scenario.rx_first(done_cycle - 1)) begin
      fail($sformatf("cycle %0d: the read set up in the first cycle after the receive reset was not taken in the next cycle",
                     done_cycle));
    end
    if (!FORWARD_ONLY && (rdata !== TB_ID_VALUE || err !== 1'b0)) begin
      fail($sformatf("cycle %0d: ID reads %08h with pslverr %b in the first cycle after reset", done_cycle,
                     rdata, err));
    end
  endtask

  task automatic wait_until_allowed(operation_t entry);
    while (!may_start(entry, cycle_i)) begin
      if (!FORWARD_ONLY && scenario.rx_first(cycle_i + 1)) begin
        probe();
        continue;
      end
      next_cycle();
    end
  endtask

  task automatic execute(operation_t entry);
    logic [31:0] rdata;
    logic err;
    longint done_cycle;
    longint started;
    bit write;

    write = entry.op == "W";
    started = cycle_i;
    transfer(write, entry.addr, entry.data, rdata, err, done_cycle);
    if (entry.op == "P") begin
      while ((rdata & entry.mask) !== (entry.data & entry.mask) && done_cycle - started < scenario.poll_timeout) begin
        repeat (POLL_CYCLES - 2) next_cycle();
        transfer(0, entry.addr, entry.data, rdata, err, done_cycle);
      end
      if ((rdata & entry.mask) !== (entry.data & entry.mask)) begin
        fail($sformatf("cycle %0d: poll of %03h timed out with %08h, waiting for %08h under mask %08h",
                       done_cycle, entry.addr, rdata, entry.data, entry.mask));
      end
    end
    if (entry.op == "R" && (rdata & entry.mask) !== (entry.data & entry.mask)) begin
      fail($sformatf("cycle %0d: read of %03h gives %08h, expected %08h under mask %08h", done_cycle,
                     entry.addr, rdata, entry.data, entry.mask));
    end
    if (entry.op != "C" && err !== entry.err) begin
      fail($sformatf("cycle %0d: %s %03h answered pslverr %b, expected %b", done_cycle, string'(entry.op),
                     entry.addr, err, entry.err));
    end
    if (entry.at == 0 && done_cycle >= scenario.first_strobe) begin
      fail($sformatf("cycle %0d: set-up operation %s %03h ended after the first strobe at %0d", done_cycle,
                     string'(entry.op), entry.addr, scenario.first_strobe));
    end
    $fwrite(apb_fd, "%0d %s %03h %08h %08h %0h\n", done_cycle, string'(entry.op), entry.addr, entry.data,
            write ? 32'h0 : rdata, err);
    executed++;
  endtask

  task automatic run();
    next_cycle();
    foreach (plan[i]) begin
      if (!served(plan[i])) begin
        left_out++;
        continue;
      end
      wait_until_allowed(plan[i]);
      execute(plan[i]);
    end
    next_cycle();
    done_o <= 1'b1;

    // Later receive resets still get their first-cycle access
    forever begin
      if (!FORWARD_ONLY && scenario.rx_first(cycle_i + 1)) begin
        probe();
      end else begin
        next_cycle();
      end
    end
  endtask

  final begin
    $fclose(apb_fd);
    $display("tb: APB: %0d of %0d operations run, %0d left out in a transmit-only run, %0d first-cycle reads",
             executed, plan.size(), left_out, probes);
  end

endmodule
