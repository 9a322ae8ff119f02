// VOQ stores and SBRG crossbar against a reference scheduler and queue model
`timescale 1ns / 1ps

module tb_xbar;

  import ksc_pkg::*;

  parameter int unsigned N = 8;
  parameter int unsigned CYCLES = 30000;

  localparam int unsigned Depth = KSC_VOQ_DEPTH;
  localparam int unsigned Credits = KSC_RELEASE_DEPTH;
  localparam int unsigned PortW = (N > 1) ? $clog2(N) : 1;
  localparam int unsigned LinkW = PortW;
  localparam int unsigned CountW = $clog2(Depth + 1);
  localparam int unsigned CreditW = $clog2(Credits + 1);
  localparam int unsigned OutLatency = 3;
  localparam int unsigned PhaseCycles = 1500;
  localparam int unsigned FillCycles = 800;
  localparam int unsigned MaxOpen = 2;
  localparam int unsigned MaxSegment = 12;

  typedef enum int unsigned {
    PHASE_RANDOM,
    PHASE_STARVE,
    PHASE_HOTSPOT,
    PHASE_SATURATE,
    PHASE_BACKLOG
  } phase_e;

  typedef struct {
    int unsigned port;
    int unsigned remaining;
    int unsigned slack;
  } segment_t;

  logic clk;
  logic rst_n;

  // VOQ side
  logic [CountW-1:0] voq_cap;
  logic [N-1:0] reserve_valid;
  logic [N-1:0][PortW-1:0] reserve_port;
  logic [N-1:0][CountW-1:0] reserve_cells;
  logic [N-1:0] reserve_ok;
  logic [N-1:0] unreserve_valid;
  logic [N-1:0][PortW-1:0] unreserve_port;
  logic [N-1:0][CountW-1:0] unreserve_cells;
  logic [N-1:0] enq_valid;
  logic [N-1:0][PortW-1:0] enq_port;
  ksc_cell_t [N-1:0] enq_cell;
  logic [N-1:0][N-1:0] request;
  logic [N-1:0] deq_valid;
  logic [N-1:0][PortW-1:0] deq_port;
  logic [N-1:0] cell_valid;
  ksc_cell_t [N-1:0] voq_cell;
  logic [N-1:0][N-1:0][CountW-1:0] occupancy;
  logic [N-1:0][N-1:0][CountW-1:0] reserved;
  logic [N-1:0][CountW-1:0] unreserved;

  // Port side
  logic [N-1:0][CreditW-1:0] credit_return;
  logic [N-1:0] out_valid;
  ksc_cell_t [N-1:0] out_cell;
  logic [N-1:0][LinkW-1:0] out_link;

  for (genvar i = 0; i < N; i++) begin : gen_voq
    ksc_rx_voq #(
        .NUM_PORTS(N),
        .DEPTH    (Depth)
    ) u_voq (
        .clk_i            (clk),
        .rst_ni           (rst_n),
        .voq_cap_i        (voq_cap),
        .reserve_valid_i  (reserve_valid[i]),
        .reserve_port_i   (reserve_port[i]),
        .reserve_cells_i  (reserve_cells[i]),
        .reserve_ok_o     (reserve_ok[i]),
        .unreserve_valid_i(unreserve_valid[i]),
        .unreserve_port_i (unreserve_port[i]),
        .unreserve_cells_i(unreserve_cells[i]),
        .enq_valid_i      (enq_valid[i]),
        .enq_port_i       (enq_port[i]),
        .enq_cell_i       (enq_cell[i]),
        .request_o        (request[i]),
        .deq_valid_i      (deq_valid[i]),
        .deq_port_i       (deq_port[i]),
        .deq_valid_o      (cell_valid[i]),
        .deq_cell_o       (voq_cell[i]),
        .occupancy_o      (occupancy[i]),
        .reserved_o       (reserved[i]),
        .unreserved_o     (unreserved[i])
    );
  end

  ksc_rx_xbar #(
      .NUM_LINKS  (N),
      .NUM_PORTS  (N),
      .CREDITS    (Credits),
      .VOQ_LATENCY(2)
  ) dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .request_i      (request),
      .deq_valid_o    (deq_valid),
      .deq_port_o     (deq_port),
      .cell_valid_i   (cell_valid),
      .cell_i         (voq_cell),
      .credit_return_i(credit_return),
      .out_valid_o    (out_valid),
      .out_cell_o     (out_cell),
      .out_link_o     (out_link)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // Queue model
  ksc_cell_t fifo[N][N][$];
  int unsigned reserved_model[N][N];
  segment_t open_segments[N][$];
  int unsigned sequence_number[N][N];
  int unsigned delivered_sequence[N][N];

  // Reference scheduler
  int unsigned slot;
  int unsigned credit[N];
  int unsigned held[N];
  int unsigned age_order[N][$];
  int unsigned rotate[N];
  logic nonempty_before[N][N];
  logic nonempty_now[N][N];
  int unsigned waited[N][N];

  // Expected outputs, one pipeline per port
  logic expect_valid[N][OutLatency];
  ksc_cell_t expect_cell[N][OutLatency];
  int unsigned expect_link[N][OutLatency];

  // Measurements
  int unsigned errors;
  int unsigned cells_in;
  int unsigned cells_out;
  int unsigned reservations;
  int unsigned refusals;
  int unsigned multi_grant_cycles;
  int unsigned unaccepted_grants;
  int unsigned unaccepted_checked;
  logic unaccepted_pending[N][N];
  int unsigned unaccepted_expect[N][N];
  int unsigned starved_grants;
  int unsigned worst_wait;
  int unsigned repeat_service;
  int unsigned saturate_cycles;
  int unsigned saturate_cells;
  int unsigned saturate_offered;
  int unsigned backlog_cycles;
  int unsigned backlog_cells;
  logic [N-1:0] last_match_valid;
  int unsigned last_match_port[N];

  // Traffic settings of the phase
  phase_e phase;
  int unsigned segment_rate;
  int unsigned enq_rate;
  int unsigned return_rate;
  int unsigned hot_port;

  function automatic int unsigned pick(int unsigned percent);
    return int'($urandom_range(99, 0) < percent);
  endfunction

  function automatic int unsigned model_cells(int unsigned i);
    int unsigned total;
    total = 0;
    for (int unsigned p = 0; p < N; p++) begin
      total += fifo[i][p].size() + reserved_model[i][p];
    end
    return total;
  endfunction

  function automatic ksc_cell_t make_cell(int unsigned i, int unsigned p, int unsigned serial,
                                          logic last);
    ksc_cell_t c;
    c.tag.kind = last ? CELL_FINAL : ($urandom_range(1, 0) != 0 ? CELL_DEFECT : CELL_BITMAP);
    c.tag.last = last;
    c.tag.link = KSC_LINK_W'(i);
    c.tag.patch = KSC_PATCH_W'($urandom_range(15, 0));
    c.tag.slot = KSC_SLOT_W'($urandom_range(15, 0));
    c.tag.round_slot = KSC_ROUND_SLOT_W'($urandom_range(3, 0));
    c.data = {8'(i), 8'(p), 32'(serial), 16'($urandom_range(16'hffff, 0))};
    return c;
  endfunction

  // Reference SBRG decision on the model state at the start of the cycle
  task automatic schedule(output logic [N-1:0][N-1:0] grant_out,
                          output logic [N-1:0][N-1:0] match_out);
    logic [N-1:0][N-1:0] wants;
    for (int unsigned i = 0; i < N; i++) begin
      int unsigned preferred_port;
      preferred_port = (i + slot) % N;
      for (int unsigned o = 0; o < N; o++) begin
        wants[i][o] = (fifo[i][o].size() != 0);
      end
      if (wants[i][preferred_port]) begin
        wants[i] = '0;
        wants[i][preferred_port] = 1'b1;
      end
    end

    grant_out = '0;
    for (int unsigned o = 0; o < N; o++) begin
      int unsigned preferred_link;
      preferred_link = (o + N - slot) % N;
      if (credit[o] != 0) begin
        if (wants[preferred_link][o]) begin
          grant_out[preferred_link][o] = 1'b1;
        end else begin
          for (int unsigned k = 0; k < age_order[o].size(); k++) begin
            if (wants[age_order[o][k]][o]) begin
              grant_out[age_order[o][k]][o] = 1'b1;
              break;
            end
          end
        end
      end else begin
        for (int unsigned i = 0; i < N; i++) begin
          if (wants[i][o]) starved_grants++;
        end
      end
    end

    match_out = '0;
    for (int unsigned i = 0; i < N; i++) begin
      int unsigned preferred_port;
      preferred_port = (i + slot) % N;
      if (grant_out[i][preferred_port]) begin
        match_out[i][preferred_port] = 1'b1;
      end else begin
        for (int unsigned k = 0; k < N; k++) begin
          int unsigned o;
          o = (rotate[i] + k) % N;
          if (match_out[i] == '0 && grant_out[i][o]) begin
            match_out[i][o] = 1'b1;
          end
        end
      end
    end
  endtask

  // Move the given inputs to the back of an output's age order, lowest first
  task automatic age_arrive(int unsigned o, logic [N-1:0] arrivals);
    int unsigned kept[$];
    kept = {};
    for (int unsigned k = 0; k < age_order[o].size(); k++) begin
      if (!arrivals[age_order[o][k]]) kept.push_back(age_order[o][k]);
    end
    for (int unsigned i = 0; i < N; i++) begin
      if (arrivals[i]) kept.push_back(i);
    end
    age_order[o] = kept;
  endtask

  task automatic check_outputs();
    for (int unsigned o = 0; o < N; o++) begin
      if (out_valid[o] != expect_valid[o][OutLatency-1]) begin
        $error("port %0d: out valid %0b, expected %0b", o, out_valid[o],
               expect_valid[o][OutLatency-1]);
        errors++;
      end else if (out_valid[o]) begin
        int unsigned serial;
        int unsigned from;
        cells_out++;
        if (out_cell[o] != expect_cell[o][OutLatency-1] ||
            int'(out_link[o]) != expect_link[o][OutLatency-1]) begin
          $error("port %0d: cell %h from link %0d, expected %h from link %0d", o, out_cell[o],
                 out_link[o], expect_cell[o][OutLatency-1], expect_link[o][OutLatency-1]);
          errors++;
        end
        // Order per pair, independent of the expected pipeline
        from   = int'(out_cell[o].data[63:56]);
        serial = int'(out_cell[o].data[47:16]);
        if (from >= N || int'(out_cell[o].data[55:48]) != o ||
            serial != delivered_sequence[from][o] + 1) begin
          $error("port %0d: cell %h out of order", o, out_cell[o]);
          errors++;
        end else begin
          delivered_sequence[from][o] = serial;
        end
        held[o]++;
      end
    end
    for (int unsigned i = 0; i < N; i++) begin
      for (int unsigned o = 0; o < N; o++) begin
        if (int'(occupancy[i][o]) != fifo[i][o].size()) begin
          $error("VOQ (%0d, %0d): occupancy %0d, model %0d", i, o, occupancy[i][o],
                 fifo[i][o].size());
          errors++;
        end
        // A grant that its input turned down leaves the VOQ as it was
        if (unaccepted_pending[i][o]) begin
          unaccepted_checked++;
          unaccepted_pending[i][o] = 1'b0;
          if (int'(occupancy[i][o]) != unaccepted_expect[i][o]) begin
            $error("VOQ (%0d, %0d): occupancy %0d after a grant it did not accept, expected %0d",
                   i, o, occupancy[i][o], unaccepted_expect[i][o]);
            errors++;
          end
        end
        if (int'(reserved[i][o]) != reserved_model[i][o]) begin
          $error("VOQ (%0d, %0d): reserved %0d, model %0d", i, o, reserved[i][o],
                 reserved_model[i][o]);
          errors++;
        end
      end
      if (int'(unreserved[i]) != Depth - model_cells(i)) begin
        $error("link %0d: unreserved %0d, model %0d", i, unreserved[i], Depth - model_cells(i));
        errors++;
      end
    end
  endtask

  // Phases rotate in a fixed order so that every kind runs at any seed
  task automatic new_phase(int unsigned cycle);
    hot_port = $urandom_range(N - 1, 0);
    phase = phase_e'((cycle / PhaseCycles) % 5);
    case (phase)
      PHASE_RANDOM: begin
        segment_rate = $urandom_range(60, 10);
        enq_rate = $urandom_range(100, 50);
        return_rate = $urandom_range(90, 30);
        voq_cap = CountW'($urandom_range(Depth, 16));
      end
      PHASE_STARVE: begin
        segment_rate = 60;
        enq_rate = 90;
        return_rate = 0;
        voq_cap = CountW'($urandom_range(Depth, 32));
      end
      PHASE_HOTSPOT: begin
        segment_rate = 70;
        enq_rate = 100;
        return_rate = 60;
        voq_cap = CountW'($urandom_range(Depth, 64));
      end
      PHASE_SATURATE: begin
        segment_rate = 100;
        enq_rate = 100;
        return_rate = 100;
        voq_cap = CountW'(Depth / 4);
      end
      default: begin
        // Credits are held back until every VOQ fills to its cap
        segment_rate = 100;
        enq_rate = 100;
        return_rate = 0;
        voq_cap = CountW'(Depth / N);
      end
    endcase
    $display("tb_xbar: cycle %0d, phase %s, cap %0d", cycle, phase.name(), voq_cap);
  endtask

  int unsigned seed;
  int unsigned serial_counter;

  initial begin
    logic [N-1:0][N-1:0] grant_model;
    logic [N-1:0][N-1:0] match_model;
    logic [N-1:0] expect_ok;

    seed = tb_ksc_common_pkg::tb_seed();
    tb_ksc_common_pkg::tb_seed_process(0);

    errors = 0;
    cells_in = 0;
    cells_out = 0;
    reservations = 0;
    refusals = 0;
    multi_grant_cycles = 0;
    unaccepted_grants = 0;
    unaccepted_checked = 0;
    starved_grants = 0;
    worst_wait = 0;
    repeat_service = 0;
    saturate_cycles = 0;
    saturate_cells = 0;
    saturate_offered = 0;
    backlog_cycles = 0;
    backlog_cells = 0;
    serial_counter = 0;
    // One clock edge passes between the reset release and the first check
    slot = 1 % N;
    last_match_valid = '0;
    for (int unsigned o = 0; o < N; o++) begin
      credit[o] = Credits;
      held[o] = 0;
      rotate[o] = 0;
      age_order[o] = {};
      for (int unsigned i = 0; i < N; i++) begin
        age_order[o].push_back(i);
        reserved_model[i][o] = 0;
        sequence_number[i][o] = 0;
        delivered_sequence[i][o] = 0;
        nonempty_before[i][o] = 1'b0;
        nonempty_now[i][o] = 1'b0;
        unaccepted_pending[i][o] = 1'b0;
        waited[i][o] = 0;
      end
      for (int unsigned k = 0; k < OutLatency; k++) begin
        expect_valid[o][k] = 1'b0;
        expect_cell[o][k]  = '0;
        expect_link[o][k]  = 0;
      end
      last_match_port[o] = 0;
    end

    rst_n = 1'b0;
    voq_cap = CountW'(Depth);
    reserve_valid = '0;
    reserve_port = '0;
    reserve_cells = '0;
    unreserve_valid = '0;
    unreserve_port = '0;
    unreserve_cells = '0;
    enq_valid = '0;
    enq_port = '0;
    enq_cell = '0;
    credit_return = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int unsigned cycle = 0; cycle < CYCLES + 4000; cycle++) begin
      logic draining;
      int unsigned backlogged;

      @(negedge clk);
      check_outputs();
      if (errors > 20) $fatal(1, "tb_xbar: stopped after %0d errors", errors);
      draining = (cycle >= CYCLES);
      if (cycle % PhaseCycles == 0 && !draining) new_phase(cycle);
      if (phase == PHASE_BACKLOG && cycle % PhaseCycles == FillCycles) return_rate = 100;
      if (cycle == CYCLES) $display("tb_xbar: cycle %0d, drain", cycle);

      for (int unsigned i = 0; i < N; i++) begin
        for (int unsigned o = 0; o < N; o++) begin
          nonempty_now[i][o] = (fifo[i][o].size() != 0);
        end
      end

      // Reference decision against the design's match
      schedule(grant_model, match_model);
      for (int unsigned i = 0; i < N; i++) begin
        logic [PortW-1:0] model_port;
        model_port = '0;
        for (int unsigned o = 0; o < N; o++) begin
          if (match_model[i][o]) model_port = PortW'(o);
        end
        if (deq_valid[i] != (match_model[i] != '0) ||
            (deq_valid[i] && deq_port[i] != model_port)) begin
          $error("link %0d: match %0b to port %0d, reference %0b to port %0d", i, deq_valid[i],
                 deq_port[i], match_model[i] != '0, model_port);
          errors++;
        end
        if ($countones(grant_model[i]) > 1) begin
          multi_grant_cycles++;
          unaccepted_grants += $countones(grant_model[i]) - 1;
        end
      end

      // Wait of every pair that holds a cell while its port has credit
      backlogged = 0;
      for (int unsigned i = 0; i < N; i++) begin
        for (int unsigned o = 0; o < N; o++) begin
          if (fifo[i][o].size() != 0) backlogged++;
          if (fifo[i][o].size() != 0 && credit[o] != 0) begin
            if (match_model[i][o]) begin
              if (waited[i][o] > worst_wait) worst_wait = waited[i][o];
              waited[i][o] = 0;
            end else begin
              waited[i][o]++;
              if (waited[i][o] >= N) begin
                $error("VOQ (%0d, %0d) waited %0d cycles with credit", i, o, waited[i][o]);
                errors++;
              end
            end
          end else begin
            waited[i][o] = 0;
          end
        end
      end
      if (phase == PHASE_SATURATE && !draining && cycle % PhaseCycles >= 200) begin
        saturate_cycles++;
        saturate_cells += $countones(match_model);
        saturate_offered += $countones(enq_valid);
      end
      if (phase == PHASE_BACKLOG && !draining && cycle % PhaseCycles > FillCycles &&
          backlogged == N * N) begin
        backlog_cycles++;
        backlog_cells += $countones(match_model);
      end

      // Stimulus per link: reservation, then enqueue, then leftover return
      for (int unsigned i = 0; i < N; i++) begin
        reserve_valid[i] = 1'b0;
        reserve_port[i] = '0;
        reserve_cells[i] = '0;
        expect_ok[i] = 1'b0;
        unreserve_valid[i] = 1'b0;
        unreserve_port[i] = '0;
        unreserve_cells[i] = '0;
        enq_valid[i] = 1'b0;
        enq_port[i] = '0;
        enq_cell[i] = '0;

        if (!draining && open_segments[i].size() < MaxOpen && pick(segment_rate) != 0) begin
          segment_t segment;
          int unsigned cells;
          segment.port = (phase == PHASE_HOTSPOT && pick(60) != 0) ? hot_port :
              $urandom_range(N - 1, 0);
          segment.remaining = $urandom_range(MaxSegment, 1);
          segment.slack = (pick(50) != 0) ? $urandom_range(3, 1) : 0;
          cells = segment.remaining + segment.slack;
          reserve_valid[i] = 1'b1;
          reserve_port[i] = PortW'(segment.port);
          reserve_cells[i] = CountW'(cells);
          expect_ok[i] = (cells <= Depth - model_cells(i)) && (fifo[i][segment.port].size(
              ) + reserved_model[i][segment.port] + cells <= int'(voq_cap));
          if (expect_ok[i]) begin
            reservations++;
            reserved_model[i][segment.port] += cells;
            open_segments[i].push_back(segment);
          end else begin
            refusals++;
          end
        end

        if (open_segments[i].size() != 0 && pick(enq_rate) != 0) begin
          int unsigned p;
          logic last;
          p = open_segments[i][0].port;
          last = (open_segments[i][0].remaining == 1);
          sequence_number[i][p]++;
          enq_valid[i] = 1'b1;
          enq_port[i]  = PortW'(p);
          enq_cell[i]  = make_cell(i, p, sequence_number[i][p], last);
          fifo[i][p].push_back(enq_cell[i]);
          reserved_model[i][p]--;
          cells_in++;
          open_segments[i][0].remaining--;
          if (last) begin
            if (open_segments[i][0].slack != 0) begin
              unreserve_valid[i] = 1'b1;
              unreserve_port[i]  = PortW'(p);
              unreserve_cells[i] = CountW'(open_segments[i][0].slack);
              reserved_model[i][p] -= open_segments[i][0].slack;
            end
            void'(open_segments[i].pop_front());
          end
        end
      end

      // Credits come back from the release side, sometimes a whole list at once
      for (int unsigned o = 0; o < N; o++) begin
        int unsigned give;
        give = 0;
        if (held[o] != 0 && (draining || pick(return_rate) != 0)) begin
          give = (draining || phase == PHASE_SATURATE || pick(20) != 0) ? held[o] :
              $urandom_range(held[o], 1);
        end
        credit_return[o] = CreditW'(give);
        held[o] -= give;
      end

      #0.5;
      for (int unsigned i = 0; i < N; i++) begin
        if (reserve_valid[i] && reserve_ok[i] != expect_ok[i]) begin
          $error("link %0d: reservation answer %0b, model %0b", i, reserve_ok[i], expect_ok[i]);
          errors++;
        end
      end

      // Model advances with the clock edge
      for (int unsigned o = 0; o < N; o++) begin
        logic [N-1:0] arrivals;
        for (int k = OutLatency - 1; k > 0; k--) begin
          expect_valid[o][k] = expect_valid[o][k-1];
          expect_cell[o][k]  = expect_cell[o][k-1];
          expect_link[o][k]  = expect_link[o][k-1];
        end
        expect_valid[o][0] = 1'b0;
        for (int unsigned i = 0; i < N; i++) begin
          arrivals[i] = match_model[i][o] || (nonempty_now[i][o] && !nonempty_before[i][o]);
          if (match_model[i][o]) begin
            expect_valid[o][0] = 1'b1;
            expect_cell[o][0]  = fifo[i][o].pop_front();
            expect_link[o][0]  = i;
            credit[o]--;
            if (last_match_valid[i] && last_match_port[i] == o) repeat_service++;
          end
        end
        age_arrive(o, arrivals);
        credit[o] += credit_return[o];
      end
      for (int unsigned i = 0; i < N; i++) begin
        last_match_valid[i] = (match_model[i] != '0);
        for (int unsigned o = 0; o < N; o++) begin
          if (match_model[i][o]) last_match_port[i] = o;
          if (grant_model[i] != '0 && match_model[i][o]) rotate[i] = (o + 1) % N;
        end
      end
      for (int unsigned i = 0; i < N; i++) begin
        for (int unsigned o = 0; o < N; o++) begin
          nonempty_before[i][o] = nonempty_now[i][o];
          if (grant_model[i][o] && !match_model[i][o]) begin
            unaccepted_pending[i][o] = 1'b1;
            unaccepted_expect[i][o]  = fifo[i][o].size();
          end
        end
      end
      slot = (slot + 1) % N;
    end

    // Everything in must be out
    for (int unsigned i = 0; i < N; i++) begin
      for (int unsigned o = 0; o < N; o++) begin
        if (fifo[i][o].size() != 0 || delivered_sequence[i][o] != sequence_number[i][o]) begin
          $error("VOQ (%0d, %0d): %0d cells left, %0d of %0d delivered", i, o, fifo[i][o].size(),
                 delivered_sequence[i][o], sequence_number[i][o]);
          errors++;
        end
      end
    end

    $display("tb_xbar: N %0d, seed %0d, cycles %0d", N, seed, CYCLES);
    $display("tb_xbar: cells in %0d, cells out %0d, reservations %0d, refused %0d", cells_in,
             cells_out, reservations, refusals);
    $display(
        "tb_xbar: multi-grant cycles %0d, unaccepted grants %0d, grants held back for credit %0d",
        multi_grant_cycles, unaccepted_grants, starved_grants);
    $display("tb_xbar: VOQs checked after a grant they did not accept %0d", unaccepted_checked);
    $display("tb_xbar: back-to-back dequeues of one VOQ %0d", repeat_service);
    $display("tb_xbar: worst wait with credit %0d cycles before service (bound %0d)", worst_wait,
             N - 1);
    $display("tb_xbar: uniform saturation %0d cells in %0d cycles, %0.3f cells per cycle of %0d",
             saturate_cells, saturate_cycles,
             (saturate_cycles == 0) ? 0.0 : real'(saturate_cells) / real'(saturate_cycles), N);
    $display("tb_xbar: uniform saturation offered %0.3f cells per cycle",
             (saturate_cycles == 0) ? 0.0 : real'(saturate_offered) / real'(saturate_cycles));
    $display("tb_xbar: all VOQs backlogged %0d cells in %0d cycles, %0.3f cells per cycle",
             backlog_cells, backlog_cycles,
             (backlog_cycles == 0) ? 0.0 : real'(backlog_cells) / real'(backlog_cycles));
    // At N = 2 an input whose preferred VOQ is empty can ask only the other
    // port, so no input ever holds two grants
    if (saturate_cycles == 0 || backlog_cycles == 0 || starved_grants == 0 ||
        (N > 2 && multi_grant_cycles == 0)) begin
      $error("tb_xbar: saturation, backlog, multi-grant or credit stall not reached");
      errors++;
    end
    if (errors != 0) begin
      $fatal(1, "tb_xbar: FAIL, %0d errors", errors);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
