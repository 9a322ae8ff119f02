// Release unit of one decoder port. Cells from the crossbar are kept in a
// 512-cell store with one list per (round slot, patch slot), and a status
// table tracks every patch round of the four open rounds. At T(r) the port
// presents round r's release word, then the DATA slots in slot order, and
// every freed cell goes back to the crossbar as a credit.
`include "ksc_assert.svh"

module ksc_rx_release
  import ksc_pkg::*;
  import ksc_rx_release_pkg::*;
#(
    parameter int unsigned PORT = 0
) (
    input  logic                                                        clk_i,
    input  logic                                                        rst_ni,
    input  logic                                                        cell_valid_i,
    input  ksc_cell_t                                                   cell_i,
    input  logic            [         KSC_CYCLE_W-1:0]                  cycle_i,
    input  logic            [         KSC_ROUND_W-1:0]                  round_i,
    input  logic            [         KSC_ROUND_W-1:0]                  round_index_i,
    input  logic                                                        strobe_i,
    input  logic            [     KSC_OPEN_ROUNDS-1:0][KSC_CYCLE_W-1:0] due_i,
    input  logic            [     KSC_OPEN_ROUNDS-1:0]                  slot_valid_i,
    input  ksc_rx_version_t                                             version_i,
    input  logic            [           KSC_SLOTS-1:0]                  slots_old_i,
    input  logic            [           KSC_SLOTS-1:0]                  slots_new_i,
    input  logic                                                        enable_i,
    output logic            [KSC_RELEASE_CREDIT_W-1:0]                  credit_return_o,
    output logic                                                        m_axis_tvalid_o,
    input  logic                                                        m_axis_tready_i,
    output logic            [          KSC_WORD_W-1:0]                  m_axis_tdata_o,
    output ksc_port_user_t                                              m_axis_tuser_o,
    output logic                                                        m_axis_tlast_o,
    output logic            [   KSC_PORT_COUNTERS-1:0]                  count_o,
    output logic                                                        fault_o
);

  localparam int unsigned Lists = KSC_RELEASE_LISTS;
  localparam int unsigned ListW = KSC_RELEASE_LIST_W;
  localparam int unsigned CreditW = KSC_RELEASE_CREDIT_W;
  localparam int unsigned ItemDepth = 8;
  localparam int unsigned ItemCountW = $clog2(ItemDepth + 1);

  // Status table
  logic [KSC_OPEN_ROUNDS-1:0] closed;
  logic [KSC_OPEN_ROUNDS-1:0][KSC_ROUND_W-1:0] slot_round;
  logic [KSC_OPEN_ROUNDS-1:0][KSC_ROUND_W-1:0] slot_index;
  ksc_release_entry_t [Lists-1:0] entry;
  logic enq_valid;
  logic [ListW-1:0] enq_list;
  logic [KSC_WORD_W-1:0] enq_data;
  logic cell_freed;
  logic late_valid;
  ksc_late_beat_t late_beat;
  logic [KSC_ROUND_W-1:0] late_round;
  logic late_taken;

  ksc_rx_release_table u_table (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .strobe_i     (strobe_i),
      .round_i      (round_i),
      .round_index_i(round_index_i),
      .cell_valid_i (cell_valid_i),
      .cell_i       (cell_i),
      .closed_i     (closed),
      .round_o      (slot_round),
      .index_o      (slot_index),
      .entry_o      (entry),
      .enq_valid_o  (enq_valid),
      .enq_list_o   (enq_list),
      .enq_data_o   (enq_data),
      .cell_freed_o (cell_freed),
      .late_valid_o (late_valid),
      .late_beat_o  (late_beat),
      .late_round_o (late_round),
      .late_taken_i (late_taken)
  );

  // Cell store
  logic deq_valid;
  logic [ListW-1:0] deq_list;
  logic read_valid;
  logic [KSC_WORD_W-1:0] read_data;
  logic free_valid;
  logic [ListW-1:0] free_list;
  logic [Lists-1:0][CreditW-1:0] occupancy;
  logic [Lists-1:0] list_empty;
  logic [CreditW-1:0] free_count;
  logic [Lists-1:0] list_many;
  logic unused;

  assign unused = ^list_many;

  ksc_cell_store #(
      .NUM_QUEUES(Lists),
      .DEPTH     (KSC_RELEASE_DEPTH),
      .DATA_W    (KSC_WORD_W)
  ) u_store (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .enq_valid_i  (enq_valid),
      .enq_queue_i  (enq_list),
      .enq_data_i   (enq_data),
      .deq_valid_i  (deq_valid),
      .deq_queue_i  (deq_list),
      .deq_valid_o  (read_valid),
      .deq_data_o   (read_data),
      .free_valid_i (free_valid),
      .free_queue_i (free_list),
      .occupancy_o  (occupancy),
      .empty_o      (list_empty),
      .two_or_more_o(list_many),
      .free_count_o (free_count)
  );

  // Timing, decisions and scheduling
  logic item_valid;
  ksc_release_item_t item;
  logic [ItemCountW-1:0] item_count;
  logic word_due;
  ksc_release_word_t word;
  logic [KSC_ROUND_W-1:0] word_round;
  logic live;
  logic [KSC_ROUND_W-1:0] live_index;
  logic seen;
  logic port_drop;
  logic erasure;
  logic budget;
  logic sched_drop;
  logic fault;

  ksc_rx_release_sched #(
      .ITEM_DEPTH(ItemDepth)
  ) u_sched (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cycle_i      (cycle_i),
      .strobe_i     (strobe_i),
      .round_index_i(round_index_i),
      .due_i        (due_i),
      .slot_valid_i (slot_valid_i),
      .version_i    (version_i),
      .slots_old_i  (slots_old_i),
      .slots_new_i  (slots_new_i),
      .enable_i     (enable_i),
      .slot_round_i (slot_round),
      .slot_index_i (slot_index),
      .entry_i      (entry),
      .list_empty_i (list_empty),
      .closed_o     (closed),
      .deq_valid_o  (deq_valid),
      .deq_list_o   (deq_list),
      .deq_valid_i  (read_valid),
      .deq_data_i   (read_data),
      .free_valid_o (free_valid),
      .free_list_o  (free_list),
      .item_valid_o (item_valid),
      .item_o       (item),
      .item_count_i (item_count),
      .word_due_o   (word_due),
      .word_o       (word),
      .word_round_o (word_round),
      .live_o       (live),
      .live_index_o (live_index),
      .seen_o       (seen),
      .port_drop_i  (port_drop),
      .stall_i      (fault),
      .erasure_o    (erasure),
      .budget_o     (budget),
      .stall_drop_o (sched_drop)
  );

  // Port
  logic delivered;
  logic late_sent;
  logic word_drop;

  ksc_rx_release_port #(
      .ITEM_DEPTH(ItemDepth)
  ) u_port (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .item_valid_i   (item_valid),
      .item_i         (item),
      .item_count_o   (item_count),
      .word_due_i     (word_due),
      .word_i         (word),
      .word_round_i   (word_round),
      .live_i         (live),
      .live_index_i   (live_index),
      .seen_i         (seen),
      .late_valid_i   (late_valid),
      .late_beat_i    (late_beat),
      .late_round_i   (late_round),
      .late_taken_o   (late_taken),
      .m_axis_tvalid_o(m_axis_tvalid_o),
      .m_axis_tready_i(m_axis_tready_i),
      .m_axis_tdata_o (m_axis_tdata_o),
      .m_axis_tuser_o (m_axis_tuser_o),
      .m_axis_tlast_o (m_axis_tlast_o),
      .drop_o         (port_drop),
      .delivered_o    (delivered),
      .late_o         (late_sent),
      .word_drop_o    (word_drop),
      .fault_o        (fault)
  );

  // Credits: cells freed on arrival, dequeued cells and whole lists
  logic [CreditW-1:0] credit_q;
  logic [CreditW-1:0] credit_d;

  assign credit_d = CreditW'(cell_freed) + CreditW'(deq_valid) +
      (free_valid ? occupancy[free_list] : '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= '0;
    end else begin
      credit_q <= credit_d;
    end
  end

  assign credit_return_o = credit_q;

  // Counter events
  always_comb begin
    count_o = '0;
    count_o[PCNT_FAULT_CYCLES] = fault;
    count_o[PCNT_STALL_DROPS] = port_drop || sched_drop;
    count_o[PCNT_LATE] = late_sent;
    count_o[PCNT_ERASURES] = erasure;
    count_o[PCNT_DELIVERED] = delivered;
    count_o[PCNT_BUDGET] = budget;
    count_o[PCNT_WORD_DROP] = word_drop;
  end

  assign fault_o = fault;

  // Assertions
  logic [KSC_ROUND_SLOT_W-1:0] open_slot;

  assign open_slot = round_index_i[KSC_ROUND_SLOT_W-1:0];

  `KSC_ASSERT_KNOWN(PortKnown, {cell_valid_i, strobe_i, m_axis_tready_i, m_axis_tvalid_o})
  `KSC_ASSERT(OpenedSlotEmpty, strobe_i |-> (&list_empty[open_slot*KSC_SLOTS+:KSC_SLOTS]))
  `KSC_ASSERT(StoreNeverFull, enq_valid |-> (free_count != '0))
  `KSC_ASSERT(OneStallDropPerCycle, !(port_drop && sched_drop))
  `KSC_ASSERT(PortInRange, PORT < KSC_NUM_PORTS)

endmodule
