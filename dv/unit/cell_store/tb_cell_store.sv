// Random enqueue, dequeue and free traffic against a queue model
`timescale 1ns / 1ps

module tb_cell_store;

  parameter int unsigned NUM_QUEUES = 8;
  parameter int unsigned DEPTH = 256;
  parameter int unsigned CYCLES = 20000;

  localparam int unsigned DataW = 32;
  localparam int unsigned QueueW = (NUM_QUEUES > 1) ? $clog2(NUM_QUEUES) : 1;
  localparam int unsigned CountW = $clog2(DEPTH + 1);
  localparam int unsigned DeqLatency = 2;
  localparam int unsigned PhaseCycles = 400;

  logic clk;
  logic rst_n;
  logic enq_valid;
  logic [QueueW-1:0] enq_queue;
  logic [DataW-1:0] enq_data;
  logic deq_valid;
  logic [QueueW-1:0] deq_queue;
  logic deq_valid_out;
  logic [DataW-1:0] deq_data_out;
  logic free_valid;
  logic [QueueW-1:0] free_queue;
  logic [NUM_QUEUES-1:0][CountW-1:0] occupancy;
  logic [NUM_QUEUES-1:0] empty;
  logic [NUM_QUEUES-1:0] two_or_more;
  logic [CountW-1:0] free_count;

  ksc_cell_store #(
      .NUM_QUEUES(NUM_QUEUES),
      .DEPTH     (DEPTH),
      .DATA_W    (DataW)
  ) dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .enq_valid_i  (enq_valid),
      .enq_queue_i  (enq_queue),
      .enq_data_i   (enq_data),
      .deq_valid_i  (deq_valid),
      .deq_queue_i  (deq_queue),
      .deq_valid_o  (deq_valid_out),
      .deq_data_o   (deq_data_out),
      .free_valid_i (free_valid),
      .free_queue_i (free_queue),
      .occupancy_o  (occupancy),
      .empty_o      (empty),
      .two_or_more_o(two_or_more),
      .free_count_o (free_count)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // Model
  logic [DataW-1:0] model[NUM_QUEUES][$];
  int unsigned model_free;
  logic expect_valid[DeqLatency];
  logic [DataW-1:0] expect_data[DeqLatency];

  // Measurements
  int unsigned errors;
  int unsigned enqueues;
  int unsigned dequeues;
  int unsigned frees;
  int unsigned freed_cells;
  int unsigned full_cycles;
  int unsigned repeat_dequeues;
  int unsigned same_queue_both;
  int unsigned popped_reused;
  int unsigned free_with_enqueue;
  int unsigned free_after_dequeue;
  int unsigned checked_cells;
  int unsigned max_queue;

  // Traffic mix of the current phase, in percent
  int unsigned enq_rate;
  int unsigned deq_rate;
  int unsigned free_rate;
  int unsigned focus;

  function automatic int unsigned pick(int unsigned percent);
    return int'($urandom_range(99, 0) < percent);
  endfunction

  function automatic int unsigned pick_queue();
    // Half the traffic goes to one queue so that long lists form
    if (pick(50) != 0) begin
      return focus;
    end
    return $urandom_range(NUM_QUEUES - 1, 0);
  endfunction

  task automatic check_outputs();
    for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
      if (int'(occupancy[q]) != model[q].size()) begin
        $error("queue %0d occupancy %0d, model %0d", q, occupancy[q], model[q].size());
        errors++;
      end
      if (empty[q] != (model[q].size() == 0)) begin
        $error("queue %0d empty flag %0b, model size %0d", q, empty[q], model[q].size());
        errors++;
      end
      if (two_or_more[q] != (model[q].size() >= 2)) begin
        $error("queue %0d two-or-more flag %0b, model size %0d", q, two_or_more[q],
               model[q].size());
        errors++;
      end
    end
    if (int'(free_count) != model_free) begin
      $error("free count %0d, model %0d", free_count, model_free);
      errors++;
    end
    if (deq_valid_out != expect_valid[DeqLatency-1]) begin
      $error("dequeue valid %0b, expected %0b", deq_valid_out, expect_valid[DeqLatency-1]);
      errors++;
    end else if (deq_valid_out) begin
      checked_cells++;
      if (deq_data_out != expect_data[DeqLatency-1]) begin
        $error("dequeued %h, expected %h", deq_data_out, expect_data[DeqLatency-1]);
        errors++;
      end
    end
  endtask

  int unsigned seed;
  int unsigned serial;
  int unsigned last_deq;
  logic last_deq_valid;

  initial begin
    seed = tb_ksc_common_pkg::tb_seed();
    tb_ksc_common_pkg::tb_seed_process(0);

    errors = 0;
    enqueues = 0;
    dequeues = 0;
    frees = 0;
    freed_cells = 0;
    full_cycles = 0;
    repeat_dequeues = 0;
    same_queue_both = 0;
    popped_reused = 0;
    free_with_enqueue = 0;
    free_after_dequeue = 0;
    checked_cells = 0;
    max_queue = 0;
    model_free = DEPTH;
    serial = 0;
    last_deq_valid = 1'b0;
    last_deq = 0;
    for (int i = 0; i < DeqLatency; i++) begin
      expect_valid[i] = 1'b0;
      expect_data[i]  = '0;
    end

    rst_n = 1'b0;
    enq_valid = 1'b0;
    enq_queue = '0;
    enq_data = '0;
    deq_valid = 1'b0;
    deq_queue = '0;
    free_valid = 1'b0;
    free_queue = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      int unsigned eq;
      int unsigned dq;
      int unsigned fq;
      logic do_enq;
      logic do_deq;
      logic do_free;

      @(negedge clk);
      check_outputs();
      if (errors > 20) $fatal(1, "tb_cell_store: stopped after %0d errors", errors);

      // New phase: fill, drain, churn or free-heavy
      if (cycle % PhaseCycles == 0) begin
        focus = $urandom_range(NUM_QUEUES - 1, 0);
        case ($urandom_range(
            3, 0
        ))
          0: begin
            enq_rate  = 90;
            deq_rate  = 20;
            free_rate = 0;
          end
          1: begin
            enq_rate  = 20;
            deq_rate  = 95;
            free_rate = 1;
          end
          2: begin
            enq_rate  = 80;
            deq_rate  = 80;
            free_rate = 2;
          end
          default: begin
            enq_rate  = 70;
            deq_rate  = 50;
            free_rate = 8;
          end
        endcase
      end

      // Dequeue from a non-empty queue, often the same one as last cycle
      do_deq = 1'b0;
      dq = 0;
      if (pick(deq_rate) != 0) begin
        if (last_deq_valid && model[last_deq].size() != 0 && pick(60) != 0) begin
          dq = last_deq;
          do_deq = 1'b1;
        end else begin
          dq = pick_queue();
          for (int unsigned k = 0; k < NUM_QUEUES; k++) begin
            if (!do_deq && model[(dq+k)%NUM_QUEUES].size() != 0) begin
              dq = (dq + k) % NUM_QUEUES;
              do_deq = 1'b1;
            end
          end
        end
      end

      // Free any queue but the one dequeued, sometimes the one dequeued last cycle
      do_free = 1'b0;
      fq = 0;
      if (pick(free_rate) != 0) begin
        fq = (last_deq_valid && pick(30) != 0) ? last_deq : pick_queue();
        do_free = !(do_deq && fq == dq);
      end

      // Enqueue while a cell is free
      do_enq = 1'b0;
      eq = 0;
      if (model_free != 0 && pick(enq_rate) != 0) begin
        eq = (do_deq && pick(30) != 0) ? dq : (do_free && pick(20) != 0) ? fq : pick_queue();
        do_enq = 1'b1;
      end

      // Model update: dequeue, then free, then enqueue
      for (int i = DeqLatency - 1; i > 0; i--) begin
        expect_valid[i] = expect_valid[i-1];
        expect_data[i]  = expect_data[i-1];
      end
      expect_valid[0] = do_deq;
      expect_data[0]  = '0;
      if (do_deq) begin
        expect_data[0] = model[dq].pop_front();
        model_free++;
        dequeues++;
        if (last_deq_valid && last_deq == dq) repeat_dequeues++;
        if (last_deq_valid && do_enq) popped_reused++;
      end
      if (do_free) begin
        frees++;
        if (last_deq_valid && last_deq == fq) free_after_dequeue++;
        if (do_enq && eq == fq) free_with_enqueue++;
        freed_cells += model[fq].size();
        model_free += model[fq].size();
        model[fq].delete();
      end
      if (do_enq) begin
        serial++;
        model[eq].push_back({QueueW'(eq), (DataW - QueueW)'(serial)});
        model_free--;
        enqueues++;
        if (do_deq && eq == dq) same_queue_both++;
        if (model[eq].size() > max_queue) max_queue = model[eq].size();
      end
      if (model_free == 0) full_cycles++;
      last_deq_valid = do_deq;
      last_deq = dq;

      enq_valid = do_enq;
      enq_queue = QueueW'(eq);
      enq_data = do_enq ? model[eq][model[eq].size()-1] : '0;
      deq_valid = do_deq;
      deq_queue = QueueW'(dq);
      free_valid = do_free;
      free_queue = QueueW'(fq);
    end

    // Drain the last reads
    @(negedge clk);
    enq_valid  = 1'b0;
    deq_valid  = 1'b0;
    free_valid = 1'b0;
    for (int unsigned k = 0; k < DeqLatency + 1; k++) begin
      check_outputs();
      for (int i = DeqLatency - 1; i > 0; i--) begin
        expect_valid[i] = expect_valid[i-1];
        expect_data[i]  = expect_data[i-1];
      end
      expect_valid[0] = 1'b0;
      @(negedge clk);
    end

    $display("tb_cell_store: queues %0d, depth %0d, seed %0d, cycles %0d", NUM_QUEUES, DEPTH, seed,
             CYCLES);
    $display("tb_cell_store: enqueues %0d, dequeues %0d, data checked %0d", enqueues, dequeues,
             checked_cells);
    $display("tb_cell_store: frees %0d (%0d cells), free with enqueue %0d, free after dequeue %0d",
             frees, freed_cells, free_with_enqueue, free_after_dequeue);
    $display("tb_cell_store: repeat dequeues %0d, enqueue and dequeue of one queue %0d",
             repeat_dequeues, same_queue_both);
    $display("tb_cell_store: popped cell reused %0d, cycles full %0d, longest queue %0d",
             popped_reused, full_cycles, max_queue);
    if (errors != 0) begin
      $fatal(1, "tb_cell_store: FAIL, %0d errors", errors);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
