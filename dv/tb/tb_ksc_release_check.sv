// Release timing: every release word must come out at ts(r) + L on the testbench's own cycle count.
// We keep our own copy of the receive timebase (round counter, ROUND set, strobe cycles) and of the
// committed LATENCY versions, built from the strobe schedule, the reset events and the APB writes.
// A version starts at a strobe index, so a ROUND write after the commit leaves its strobe in place.
module tb_ksc_release_check
  import tb_ksc_pkg::*;
#(
  parameter int unsigned NUM_PORTS = 8
) (
  input logic                      clk_i,
  input longint                    cycle_i,
  input logic [NUM_PORTS-1:0]      tvalid_i,
  input logic [NUM_PORTS-1:0]      tready_i,
  input logic [NUM_PORTS-1:0][18:0] tuser_i,
  input logic                      write_valid_i,
  input logic [11:0]               write_addr_i,
  input logic [31:0]               write_data_i
);

  localparam logic [11:0] REG_PERIOD = 12'h008;
  localparam logic [11:0] REG_LATENCY = 12'h00C;
  localparam logic [11:0] REG_ROUND = 12'h010;
  localparam logic [11:0] REG_COMMIT = 12'h02C;
  localparam int unsigned LATENCY_MIN = 64;
  localparam int unsigned PERIOD_MIN = 360;
  localparam int unsigned PERIOD_MAX = 4096;
  localparam int unsigned SWITCH_SETTLE = 4;

  typedef struct {
    bit          valid;
    longint      switch_index;
    longint      period;
    longint      latency;
  } version_t;

  tb_ksc_case  scenario;
  logic [15:0] round_q;
  bit          round_set_q;
  logic [15:0] round_next_q;
  longint      staged_period_q;
  longint      staged_latency_q;
  bit          commit_pending_q;
  logic [15:0] commit_round_q;
  longint      decide_at_q;
  longint      index_q;
  version_t    old_q;
  version_t    new_q;
  longint      strobe_at[logic [15:0]];
  longint      index_at[logic [15:0]];
  bit          held_q[NUM_PORTS];
  int          checked;
  int          relaxed;

  initial begin
    scenario = get_case();
    checked = 0;
    relaxed = 0;
    clear();
    for (int port = 0; port < NUM_PORTS; port++) begin
      held_q[port] = 0;
    end
  end

  function automatic void clear();
    round_q = 16'hFFFF;
    round_set_q = 0;
    round_next_q = '0;
    staged_period_q = 360;
    staged_latency_q = 1024;
    commit_pending_q = 0;
    commit_round_q = '0;
    decide_at_q = 0;
    index_q = -1;
    old_q = '{valid: 0, switch_index: 0, period: 0, latency: 0};
    new_q = '{valid: 0, switch_index: 0, period: 0, latency: 0};
    strobe_at.delete();
    index_at.delete();
  endfunction

  // Decided 16 x NUM_LINKS + 1 cycles after the access phase at the earliest, and held until the
  // fourth strobe after the previous switch strobe. R becomes a count of strobes when applied.
  function automatic void try_commit(longint cycle);
    logic [15:0] distance;
    bit refused;
    if (!commit_pending_q || cycle < decide_at_q) begin
      return;
    end
    if (new_q.valid && index_q < new_q.switch_index + SWITCH_SETTLE) begin
      return;
    end
    commit_pending_q = 0;
    distance = commit_round_q - round_q;
    refused = staged_latency_q > 3 * staged_period_q || staged_latency_q < LATENCY_MIN
           || staged_period_q < PERIOD_MIN || staged_period_q > PERIOD_MAX
           || distance == 16'd0 || distance[15];
    if (refused) begin
      $display("tb: cycle %0d: commit of round %0d is refused by the rules", cycle, commit_round_q);
      return;
    end
    old_q = new_q;
    new_q = '{valid: 1, switch_index: index_q + longint'(distance), period: staged_period_q,
              latency: staged_latency_q};
  endfunction

  function automatic bit version_of(logic [15:0] round, output version_t version);
    if (new_q.valid && index_at[round] >= new_q.switch_index) begin
      version = new_q;
      return 1;
    end
    version = old_q;
    return old_q.valid;
  endfunction

  function automatic void check_release(int port, logic [15:0] round, longint cycle);
    version_t version;
    longint due;
    if (!strobe_at.exists(round)) begin
      fail($sformatf("cycle %0d: port %0d presents a release word for round %0d, which has no strobe",
                     cycle, port, round));
      return;
    end
    if (!version_of(round, version)) begin
      fail($sformatf("cycle %0d: port %0d presents a release word for round %0d before any commit applies",
                     cycle, port, round));
      return;
    end
    due = strobe_at[round] + version.latency;
    if (scenario.stalled_between(port, due - version.period, due)) begin
      relaxed++;
      if (cycle < due) begin
        fail($sformatf("cycle %0d: port %0d release word of round %0d is early, due at %0d", cycle, port,
                       round, due));
      end
      return;
    end
    checked++;
    if (cycle != due) begin
      fail($sformatf("cycle %0d: port %0d release word of round %0d, due at ts %0d + L %0d = %0d (deviation %0d)",
                     cycle, port, round, strobe_at[round], version.latency, due, cycle - due));
    end
  endfunction

  always @(posedge clk_i) begin
    longint cycle;
    cycle = cycle_i;

    if (scenario.rx_down(cycle)) begin
      clear();
    end else begin
      // Writes of the previous cycle come before this cycle's strobe
      if (write_valid_i) begin
        case (write_addr_i)
          REG_PERIOD: staged_period_q = write_data_i[12:0];
          REG_LATENCY: staged_latency_q = write_data_i[13:0];
          REG_ROUND: begin
            round_set_q = 1;
            round_next_q = write_data_i[15:0];
          end
          // The write's access phase was the cycle before
          REG_COMMIT: begin
            commit_pending_q = 1;
            commit_round_q = write_data_i[15:0];
            decide_at_q = cycle - 1 + 16 * scenario.num_links + 1;
          end
          default: ;
        endcase
      end

      // The decision comes ahead of a strobe in the same cycle
      try_commit(cycle);
      if (scenario.is_strobe(cycle)) begin
        round_q = round_set_q ? round_next_q : round_q + 16'd1;
        round_set_q = 0;
        index_q++;
        strobe_at[round_q] = cycle;
        index_at[round_q] = index_q;
        try_commit(cycle);
      end
    end

    for (int port = 0; port < NUM_PORTS; port++) begin
      if (tvalid_i[port] === 1'b1 && !held_q[port] && tuser_i[port][18:16] == 3'd0 && scenario.settled(cycle)) begin
        check_release(port, tuser_i[port][15:0], cycle);
      end
      held_q[port] = (tvalid_i[port] === 1'b1) && (tready_i[port] !== 1'b1);
    end
  end

  final begin
    $display("tb: release words checked at their exact cycle: %0d, checked only for lateness after stalls: %0d",
             checked, relaxed);
  end

endmodule
