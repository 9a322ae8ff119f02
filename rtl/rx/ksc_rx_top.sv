// Receive build of Kagu-SCL
`include "ksc_assert.svh"

module ksc_rx_top
  import ksc_pkg::*;
#(
    parameter int unsigned NUM_LINKS = KSC_NUM_LINKS,
    parameter int unsigned NUM_PORTS = KSC_NUM_PORTS
) (
    input  logic                                                        clk_i,
    input  logic                                                        rst_ni,
    input  logic                                                        round_strobe_i,
    input  logic           [     NUM_LINKS-1:0][KSC_NUM_LANES-1:0][7:0] phy_rx_data_i,
    input  logic           [     NUM_LINKS-1:0][KSC_NUM_LANES-1:0]      phy_rx_valid_i,
    output logic           [     NUM_LINKS-1:0][              7:0]      ret_tx_data_o,
    input  logic           [KSC_APB_ADDR_W-1:0]                         paddr_i,
    input  logic                                                        psel_i,
    input  logic                                                        penable_i,
    input  logic                                                        pwrite_i,
    input  logic           [              31:0]                         pwdata_i,
    input  logic           [               3:0]                         pstrb_i,
    input  logic           [               2:0]                         pprot_i,
    output logic           [              31:0]                         prdata_o,
    output logic                                                        pready_o,
    output logic                                                        pslverr_o,
    output logic           [     NUM_PORTS-1:0]                         m_axis_tvalid_o,
    input  logic           [     NUM_PORTS-1:0]                         m_axis_tready_i,
    output logic           [     NUM_PORTS-1:0][   KSC_WORD_W-1:0]      m_axis_tdata_o,
    output ksc_port_user_t [     NUM_PORTS-1:0]                         m_axis_tuser_o,
    output logic           [     NUM_PORTS-1:0]                         m_axis_tlast_o,
    output logic                                                        irq_o
);

  localparam int unsigned LinkW = (NUM_LINKS > 1) ? $clog2(NUM_LINKS) : 1;
  localparam int unsigned PortW = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1;
  localparam int unsigned VoqCountW = $clog2(KSC_VOQ_DEPTH + 1);
  localparam int unsigned CreditW = $clog2(KSC_RELEASE_DEPTH + 1);

  // Reset
  logic rst_n;

  ksc_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // Timebase
  logic [KSC_CYCLE_W-1:0] cycle;
  logic [KSC_ROUND_W-1:0] round;
  logic [KSC_ROUND_W-1:0] round_index;
  logic round_valid;
  logic round_set_pending;
  logic round_set_valid;
  logic [KSC_ROUND_W-1:0] round_set;
  logic strobe;
  logic round_set_taken;
  logic [KSC_OPEN_ROUNDS-1:0][KSC_CYCLE_W-1:0] ts;
  logic [KSC_OPEN_ROUNDS-1:0][KSC_CYCLE_W-1:0] due;
  logic [KSC_OPEN_ROUNDS-1:0] slot_valid;
  logic [KSC_OPEN_ROUNDS-1:0][KSC_ROUND_W-1:0] slot_round;
  logic [KSC_OPEN_ROUNDS-1:0] slot_filled;

  // Control
  ksc_rx_cfg_t cfg;
  ksc_rx_version_t version;
  ksc_link_map_t [NUM_LINKS-1:0] map_old;
  ksc_link_map_t [NUM_LINKS-1:0] map_new;
  logic [NUM_PORTS-1:0][KSC_SLOTS-1:0] slots_old;
  logic [NUM_PORTS-1:0][KSC_SLOTS-1:0] slots_new;
  logic [NUM_LINKS-1:0][KSC_NUM_LANES-1:0] lane_allow;
  logic [NUM_LINKS-1:0] fwd_valid;
  logic [NUM_LINKS-1:0] fwd_ready;
  logic [NUM_LINKS-1:0][KSC_TAG_W-1:0] fwd_tag;
  logic [NUM_LINKS-1:0][KSC_TX_ADDR_W-1:0] fwd_addr;
  logic [NUM_LINKS-1:0][31:0] fwd_data;
  logic [NUM_LINKS-1:0] ack_valid;
  logic [NUM_LINKS-1:0][KSC_TAG_W-1:0] ack_tag;
  logic [NUM_LINKS-1:0][7:0] ack_status;
  logic [NUM_LINKS-1:0] txstat_valid;
  logic [NUM_LINKS-1:0][KSC_WORD_W-1:0] txstat;
  logic [NUM_LINKS-1:0][KSC_LINK_COUNTERS-1:0] link_count;
  logic [NUM_PORTS-1:0][KSC_PORT_COUNTERS-1:0] port_count;
  logic [NUM_LINKS-1:0][KSC_NUM_LANES-1:0] lane_up;
  logic [NUM_LINKS-1:0] restart;
  logic [NUM_LINKS-1:0] numbering;
  logic [NUM_PORTS-1:0] decoder_fault;

  // Crossbar
  logic [NUM_LINKS-1:0][NUM_PORTS-1:0] voq_request;
  logic [NUM_LINKS-1:0] voq_deq_valid;
  logic [NUM_LINKS-1:0][PortW-1:0] voq_deq_port;
  logic [NUM_LINKS-1:0] voq_cell_valid;
  ksc_cell_t [NUM_LINKS-1:0] voq_cell;
  logic [NUM_PORTS-1:0][CreditW-1:0] credit_return;
  logic [NUM_PORTS-1:0] out_valid;
  ksc_cell_t [NUM_PORTS-1:0] out_cell;
  logic [NUM_PORTS-1:0][LinkW-1:0] out_link;

  ksc_rx_timebase u_timebase (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .round_strobe_i     (round_strobe_i),
      .round_set_valid_i  (round_set_valid),
      .round_set_i        (round_set),
      .version_i          (version),
      .cycle_o            (cycle),
      .round_o            (round),
      .round_index_o      (round_index),
      .round_valid_o      (round_valid),
      .round_set_pending_o(round_set_pending),
      .strobe_o           (strobe),
      .round_set_taken_o  (round_set_taken),
      .ts_o               (ts),
      .due_o              (due),
      .slot_valid_o       (slot_valid),
      .slot_round_o       (slot_round),
      .slot_filled_o      (slot_filled)
  );

  ksc_rx_control #(
      .NUM_LINKS(NUM_LINKS),
      .NUM_PORTS(NUM_PORTS)
  ) u_control (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .paddr_i            (paddr_i),
      .psel_i             (psel_i),
      .penable_i          (penable_i),
      .pwrite_i           (pwrite_i),
      .pwdata_i           (pwdata_i),
      .pstrb_i            (pstrb_i),
      .pprot_i            (pprot_i),
      .prdata_o           (prdata_o),
      .pready_o           (pready_o),
      .pslverr_o          (pslverr_o),
      .irq_o              (irq_o),
      .cycle_i            (cycle),
      .round_i            (round),
      .round_index_i      (round_index),
      .round_set_pending_i(round_set_pending),
      .round_set_valid_o  (round_set_valid),
      .round_set_o        (round_set),
      .cfg_o              (cfg),
      .version_o          (version),
      .map_old_o          (map_old),
      .map_new_o          (map_new),
      .slots_old_o        (slots_old),
      .slots_new_o        (slots_new),
      .lane_allow_o       (lane_allow),
      .fwd_valid_o        (fwd_valid),
      .fwd_ready_i        (fwd_ready),
      .fwd_tag_o          (fwd_tag),
      .fwd_addr_o         (fwd_addr),
      .fwd_data_o         (fwd_data),
      .ack_valid_i        (ack_valid),
      .ack_tag_i          (ack_tag),
      .ack_status_i       (ack_status),
      .txstat_valid_i     (txstat_valid),
      .txstat_i           (txstat),
      .link_count_i       (link_count),
      .port_count_i       (port_count),
      .lane_up_i          (lane_up),
      .restart_i          (restart),
      .numbering_i        (numbering),
      .decoder_fault_i    (decoder_fault)
  );

  // ---------------------------------------------------------------------------
  // Links
  // ---------------------------------------------------------------------------

  for (genvar l = 0; l < NUM_LINKS; l++) begin : gen_link
    ksc_rx_bytes_t bytes;
    ksc_lane_mask_t mask_seen;
    logic lane_down;
    logic seg_valid;
    logic seg_ready;
    ksc_rx_payload_t seg;
    logic nak_valid;
    logic nak_ready;
    logic [KSC_SEQ_W-1:0] nak_seq;
    logic nak_report;
    logic report_valid;
    logic [KSC_SEQ_W-1:0] report_seq;
    logic report_drop;
    logic count_pair;
    logic count_reference;
    logic [KSC_LINK_COUNTERS-1:0] segment_count;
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
    logic window_held_d;
    logic window_held_q;
    logic [NUM_PORTS-1:0][VoqCountW-1:0] occupancy;
    logic [NUM_PORTS-1:0][VoqCountW-1:0] reserved;
    logic [VoqCountW-1:0] unreserved;

    ksc_rx_lane u_lane (
        .clk_i         (clk_i),
        .rst_ni        (rst_n),
        .phy_rx_data_i (phy_rx_data_i[l]),
        .phy_rx_valid_i(phy_rx_valid_i[l]),
        .cfg_i         (cfg),
        .bytes_o       (bytes),
        .lane_up_o     (lane_up[l]),
        .mask_seen_o   (mask_seen),
        .lane_down_o   (lane_down)
    );

    ksc_rx_segment u_segment (
        .clk_i         (clk_i),
        .rst_ni        (rst_n),
        .bytes_i       (bytes),
        .enable_i      (cfg.enable),
        .round_i       (round),
        .round_index_i (round_index),
        .round_valid_i (round_valid),
        .slot_round_i  (slot_round),
        .slot_filled_i (slot_filled),
        .due_i         (due),
        .slot_valid_i  (slot_valid),
        .cycle_i       (cycle),
        .retry_budget_i(cfg.retry_budget),
        .seg_valid_o   (seg_valid),
        .seg_ready_i   (seg_ready),
        .seg_o         (seg),
        .nak_valid_o   (nak_valid),
        .nak_ready_i   (nak_ready),
        .nak_seq_o     (nak_seq),
        .nak_report_o  (nak_report),
        .ack_valid_o   (ack_valid[l]),
        .ack_tag_o     (ack_tag[l]),
        .ack_status_o  (ack_status[l]),
        .txstat_valid_o(txstat_valid[l]),
        .txstat_o      (txstat[l]),
        .count_o       (segment_count),
        .restart_o     (restart[l]),
        .numbering_o   (numbering[l])
    );

    ksc_rx_return_tx u_return_tx (
        .clk_i         (clk_i),
        .rst_ni        (rst_n),
        .nak_valid_i   (nak_valid),
        .nak_ready_o   (nak_ready),
        .nak_seq_i     (nak_seq),
        .nak_report_i  (nak_report),
        .report_valid_i(report_valid),
        .report_seq_i  (report_seq),
        .report_drop_o (report_drop),
        .fwd_valid_i   (fwd_valid[l]),
        .fwd_ready_o   (fwd_ready[l]),
        .fwd_tag_i     (fwd_tag[l]),
        .fwd_addr_i    (fwd_addr[l]),
        .fwd_data_i    (fwd_data[l]),
        .lane_up_i     (lane_up[l]),
        .lane_allow_i  (lane_allow[l]),
        .mask_seen_i   (mask_seen),
        .ret_tx_data_o (ret_tx_data_o[l])
    );

    ksc_rx_recon #(
        .LINK(l)
    ) u_recon (
        .clk_i            (clk_i),
        .rst_ni           (rst_n),
        .seg_valid_i      (seg_valid),
        .seg_ready_o      (seg_ready),
        .seg_i            (seg),
        .map_old_i        (map_old[l]),
        .map_new_i        (map_new[l]),
        .version_i        (version),
        .round_i          (round),
        .round_index_i    (round_index),
        .strobe_i         (strobe),
        .reference_clear_i(round_set_taken),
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
        .report_valid_o   (report_valid),
        .report_seq_o     (report_seq),
        .count_pair_o     (count_pair),
        .count_reference_o(count_reference)
    );

    // A commit never maps a patch to a port outside the build, so the port
    // numbers fit the VOQ's narrower index
    ksc_rx_voq #(
        .NUM_PORTS(NUM_PORTS),
        .DEPTH    (KSC_VOQ_DEPTH)
    ) u_voq (
        .clk_i            (clk_i),
        .rst_ni           (rst_n),
        .voq_cap_i        (cfg.voq_cap),
        .reserve_valid_i  (reserve_valid),
        .reserve_port_i   (reserve_port[PortW-1:0]),
        .reserve_cells_i  (reserve_cells),
        .reserve_ok_o     (reserve_ok),
        .unreserve_valid_i(release_valid),
        .unreserve_port_i (release_port[PortW-1:0]),
        .unreserve_cells_i(release_cells),
        .enq_valid_i      (enq_valid),
        .enq_port_i       (enq_port[PortW-1:0]),
        .enq_cell_i       (enq_cell),
        .request_o        (voq_request[l]),
        .deq_valid_i      (voq_deq_valid[l]),
        .deq_port_i       (voq_deq_port[l]),
        .deq_valid_o      (voq_cell_valid[l]),
        .deq_cell_o       (voq_cell[l]),
        .occupancy_o      (occupancy),
        .reserved_o       (reserved),
        .unreserved_o     (unreserved)
    );

    // Window events of the segment checker and of reconstruction. A counter
    // takes one event a cycle, so the second of a pair is held for a cycle.
    // Reconstruction raises at most one every other cycle and the checker one
    // per segment, so the hold is empty again before a third can come.
    assign window_held_d = (segment_count[LCNT_WINDOW] && aged) ||
        (window_held_q && (segment_count[LCNT_WINDOW] || aged));

    always_ff @(posedge clk_i or negedge rst_n) begin
      if (!rst_n) begin
        window_held_q <= 1'b0;
      end else begin
        window_held_q <= window_held_d;
      end
    end

    // Link counters: the segment checker owns all but five
    always_comb begin
      link_count[l] = segment_count;
      link_count[l][LCNT_LANE_DOWN] = lane_down;
      link_count[l][LCNT_OVERFLOW] = overflow;
      link_count[l][LCNT_DISABLED] = disabled;
      link_count[l][LCNT_PAIR] = count_pair;
      link_count[l][LCNT_REFERENCE] = count_reference;
      link_count[l][LCNT_WINDOW] = segment_count[LCNT_WINDOW] || aged || window_held_q;
    end

    `KSC_ASSERT_CLK(WindowEventsKept, !(segment_count[LCNT_WINDOW] && aged && window_held_q), clk_i,
                    rst_n)

    logic unused_link;

    assign unused_link = ^{
      occupancy,
      reserved,
      unreserved,
      segment_count[LCNT_LANE_DOWN],
      segment_count[LCNT_OVERFLOW],
      segment_count[LCNT_DISABLED],
      segment_count[LCNT_PAIR],
      segment_count[LCNT_REFERENCE],
      report_drop,
      reserve_port,
      release_port,
      enq_port
    };
  end

  // ---------------------------------------------------------------------------
  // Crossbar and ports
  // ---------------------------------------------------------------------------

  ksc_rx_xbar #(
      .NUM_LINKS(NUM_LINKS),
      .NUM_PORTS(NUM_PORTS),
      .CREDITS  (KSC_RELEASE_DEPTH)
  ) u_xbar (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .request_i      (voq_request),
      .deq_valid_o    (voq_deq_valid),
      .deq_port_o     (voq_deq_port),
      .cell_valid_i   (voq_cell_valid),
      .cell_i         (voq_cell),
      .credit_return_i(credit_return),
      .out_valid_o    (out_valid),
      .out_cell_o     (out_cell),
      .out_link_o     (out_link)
  );

  for (genvar o = 0; o < NUM_PORTS; o++) begin : gen_port
    ksc_rx_release #(
        .PORT(o)
    ) u_release (
        .clk_i          (clk_i),
        .rst_ni         (rst_n),
        .cell_valid_i   (out_valid[o]),
        .cell_i         (out_cell[o]),
        .cycle_i        (cycle),
        .round_i        (round),
        .round_index_i  (round_index),
        .strobe_i       (strobe),
        .due_i          (due),
        .slot_valid_i   (slot_valid),
        .version_i      (version),
        .slots_old_i    (slots_old[o]),
        .slots_new_i    (slots_new[o]),
        .enable_i       (cfg.enable),
        .credit_return_o(credit_return[o]),
        .m_axis_tvalid_o(m_axis_tvalid_o[o]),
        .m_axis_tready_i(m_axis_tready_i[o]),
        .m_axis_tdata_o (m_axis_tdata_o[o]),
        .m_axis_tuser_o (m_axis_tuser_o[o]),
        .m_axis_tlast_o (m_axis_tlast_o[o]),
        .count_o        (port_count[o]),
        .fault_o        (decoder_fault[o])
    );
  end

  // The link of a cell also rides in its tag
  logic unused_top;

  assign unused_top = ^{out_link, ts};

  // Assertions
`ifndef SYNTHESIS
  // A run from a random state whose synchronized reset starts low has no falling reset edge,
  // so the simulator leaves the flops random until the first clock edge, where silicon clears
  // them at once. The reset check therefore starts at the second edge.
  logic first_edge;

  initial begin
    first_edge = 1'b1;
  end

  always @(posedge clk_i) begin
    first_edge <= 1'b0;
  end
`endif

  `KSC_ASSERT_KNOWN(PortValidKnown, m_axis_tvalid_o)
  `KSC_ASSERT_KNOWN(ReadyKnown, pready_o)
  `KSC_ASSERT_CLK(
      QuietInReset,
      !rst_n && !first_edge |-> !pready_o && m_axis_tvalid_o == '0 && ret_tx_data_o == '1, clk_i,
      1'b1)
  for (genvar l = 0; l < NUM_LINKS; l++) begin : gen_link_checks
    `KSC_ASSERT(CellLinkMatches, voq_cell_valid[l] |-> voq_cell[l].tag.link == KSC_LINK_W'(l))
  end

`ifndef SYNTHESIS
  // Own round of every cell. A cell carries only its round slot, so we take
  // its round number when reconstruction enqueues it, as the number that the
  // timebase holds in that slot (reconstruction enqueues only for the current
  // round index and the three before it), and follow it to the port in its
  // (link, port) queue, which keeps its order. Each cell taken by a release
  // store must then find its round slot holding its own round, which fails if
  // it arrived after the slot opened for a round four later.
  localparam int unsigned RsW = KSC_ROUND_SLOT_W;

  logic [NUM_LINKS-1:0] shadow_enq_valid;
  logic [NUM_LINKS-1:0][KSC_PORT_W-1:0] shadow_enq_port;
  logic [NUM_LINKS-1:0][RsW-1:0] shadow_enq_slot;
  logic [KSC_ROUND_W-1:0] shadow_queue[NUM_LINKS][NUM_PORTS][$];
  logic [NUM_PORTS-1:0] own_valid_q;
  logic [NUM_PORTS-1:0] own_known_q;
  logic [NUM_PORTS-1:0][RsW-1:0] own_slot_q;
  logic [NUM_PORTS-1:0][KSC_ROUND_W-1:0] own_round_q;

  for (genvar l = 0; l < NUM_LINKS; l++) begin : gen_shadow_taps
    assign shadow_enq_valid[l] = gen_link[l].enq_valid;
    assign shadow_enq_port[l]  = gen_link[l].enq_port;
    assign shadow_enq_slot[l]  = gen_link[l].enq_cell.tag.round_slot;
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      for (int l = 0; l < NUM_LINKS; l++) begin
        for (int o = 0; o < NUM_PORTS; o++) begin
          shadow_queue[l][o].delete();
        end
      end
      own_valid_q <= '0;
      own_known_q <= '0;
      own_slot_q  <= '0;
      own_round_q <= '0;
    end else begin
      for (int l = 0; l < NUM_LINKS; l++) begin
        if (shadow_enq_valid[l]) begin
          shadow_queue[l][shadow_enq_port[l]].push_back(slot_round[shadow_enq_slot[l]]);
        end
      end
      for (int o = 0; o < NUM_PORTS; o++) begin
        own_valid_q[o] <= out_valid[o];
        own_known_q[o] <= 1'b0;
        if (out_valid[o]) begin
          own_slot_q[o] <= out_cell[o].tag.round_slot;
          if (shadow_queue[out_cell[o].tag.link][o].size() != 0) begin
            own_known_q[o] <= 1'b1;
            own_round_q[o] <= shadow_queue[out_cell[o].tag.link][o].pop_front();
          end
        end
      end
    end
  end

  for (genvar o = 0; o < NUM_PORTS; o++) begin : gen_own_round_checks
    `KSC_ASSERT(CellFromReconstruction, own_valid_q[o] |-> own_known_q[o])
    `KSC_ASSERT(CellInOwnRound,
                (own_valid_q[o] && own_known_q[o]) |->
                gen_port[o].u_release.slot_round[own_slot_q[o]] == own_round_q[o])
  end
`endif

endmodule
