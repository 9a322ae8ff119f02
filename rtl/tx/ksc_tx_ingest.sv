// Measurement ingest and detection events. Each accepted beat is XORed with
// the same beat of the patch's previous round from the history RAM, and the
// round-level outcome (incomplete, history, readout erasure, data) is decided
// in the stage that tracks the open round. The history is read and rewritten
// in the same cycle at the same address, so the RAM returns the old results
// without any forwarding. Event words wait in a small queue in front of the coder,
// which an empty queue passes straight through.
`include "ksc_assert.svh"

module ksc_tx_ingest
  import ksc_pkg::*;
(
    input  logic                                 clk_i,
    // The synchronized reset also gates TREADY, see the input stage.
    // verilator lint_off SYNCASYNCNET
    input  logic                                 rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                                 round_strobe_i,
    input  logic                                 s_axis_tvalid_i,
    output logic                                 s_axis_tready_o,
    input  logic             [   KSC_WORD_W-1:0] s_axis_tdata_i,
    input  logic                                 s_axis_tlast_i,
    input  ksc_ingest_user_t                     s_axis_tuser_i,
    input  ksc_tx_cfg_t                          cfg_i,
    input  logic             [KSC_TX_TIME_W-1:0] time_i,
    output logic                                 evt_valid_o,
    input  logic                                 evt_ready_i,
    output ksc_event_beat_t                      evt_o,
    output logic                                 discard_o
);

  localparam int unsigned HistAddrWidth = $clog2(KSC_HISTORY_DEPTH);
  // Ten words keep a beat a cycle flowing while one word waits for the
  // coder: three slots in flight, the next beat and the strobe reserve
  // hold back nine.
  localparam int unsigned QueueDepth = 10;
  localparam int unsigned QueuePtrWidth = $clog2(QueueDepth);
  localparam int unsigned QueueCountWidth = $clog2(QueueDepth + 1);
  // Words one pipeline slot can push: a closing word and a beat word
  localparam int unsigned WordsPerSlot = 2;
  // Room kept for a strobe that closes a round while the stream is stalled
  localparam int unsigned StrobeReserve = 1;

  typedef enum logic [1:0] {
    HIST_RESET   = 2'd0,
    HIST_VALID   = 2'd1,
    HIST_INVALID = 2'd2
  } hist_state_e;

  // Events of the last beat above n are cleared; bits used in that beat
  function automatic logic [6:0] last_beat_bits(input logic [KSC_DIST_W-1:0] code);
    logic [5:0] remainder;
    remainder = 6'(ksc_stabilizers(code));
    return (remainder == 6'd0) ? 7'd64 : {1'b0, remainder};
  endfunction

  // ---------------------------------------------------------------------------
  // Input stage
  // ---------------------------------------------------------------------------

  logic                                 accept;
  logic                                 stall_q;
  logic                                 in_beat_q;
  logic                                 in_strobe_q;
  logic             [   KSC_WORD_W-1:0] in_data_q;
  logic                                 in_last_q;
  ksc_ingest_user_t                     in_user_q;
  logic             [KSC_TX_TIME_W-1:0] in_time_q;

  // The synchronized reset gates TREADY so that a beat offered in the first
  // cycle after release is taken.
  assign s_axis_tready_o = rst_ni && !stall_q;
  assign accept = s_axis_tvalid_i && s_axis_tready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_beat_q   <= 1'b0;
      in_strobe_q <= 1'b0;
      in_last_q   <= 1'b0;
      in_user_q   <= '0;
      in_time_q   <= '0;
    end else begin
      in_beat_q   <= accept;
      in_strobe_q <= round_strobe_i;
      in_time_q   <= time_i;
      if (accept) begin
        in_last_q <= s_axis_tlast_i;
        in_user_q <= s_axis_tuser_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      in_data_q <= s_axis_tdata_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Configuration version of the round tag
  // ---------------------------------------------------------------------------

  logic                                from_switch;
  logic                                near_switch;
  logic                                strobe_past_window;
  logic              [KSC_ROUND_W-1:0] begun_next_q;
  logic                                begun_valid_q;
  logic                                settled_q;
  logic                                settled_d;
  logic                                settled;
  logic                                settles;
  logic                                use_new;
  ksc_tx_patch_cfg_t                   cfg_old;
  ksc_tx_patch_cfg_t                   cfg_new;
  ksc_tx_patch_cfg_t                   cfg_round;
  ksc_pair_mode_e                      cfg_pair_mode;

  // Rounds R to R + 3, by equality on the upper 14 bits, because taking them
  // from the low bits of the full difference made synthesis build a ripple
  // subtractor for the pick's sign as well.
  function automatic logic switch_window(input logic [KSC_ROUND_W-1:0] round,
                                         input logic [KSC_ROUND_W-1:0] switch_round);
    logic [KSC_ROUND_W-3:0] next_group;
    next_group = switch_round[KSC_ROUND_W-1:2] + 1'b1;
    return ((round[KSC_ROUND_W-1:2] == switch_round[KSC_ROUND_W-1:2]) &&
            (round[1:0] >= switch_round[1:0])) ||
           ((round[KSC_ROUND_W-1:2] == next_group) && (round[1:0] < switch_round[1:0]));
  endfunction

  // Round that the next strobe begins: one past the last tag taken, and one
  // more for every strobe since. A strobe in the cycle of a beat begins the
  // round after the one known before that cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      begun_next_q  <= '0;
      begun_valid_q <= 1'b0;
    end else if (in_beat_q) begin
      begun_next_q  <= in_user_q.round + 1'b1;
      begun_valid_q <= 1'b1;
    end else if (in_strobe_q) begin
      begun_next_q <= begun_next_q + 1'b1;
    end
  end

  // Once a round 4 to 2^15 - 1 past the switch round has begun, by a beat
  // of it or by the strobes after an earlier tag, every later round takes
  // the new version until the next commit, whatever its tag. So silent
  // rounds and tag jumps never bring the old version back. The commit pulse
  // comes with the new versions, so in that cycle the settled state of the
  // version before is masked.
  assign from_switch = ksc_round_at_or_after(in_user_q.round, cfg_i.switch_round);
  assign near_switch = switch_window(in_user_q.round, cfg_i.switch_round);
  assign strobe_past_window = in_strobe_q && begun_valid_q &&
      ksc_round_at_or_after(begun_next_q, cfg_i.switch_round) &&
      !switch_window(begun_next_q, cfg_i.switch_round);
  assign settled = settled_q && !cfg_i.commit;
  assign settles = cfg_i.switch_valid &&
      ((in_beat_q && from_switch && !near_switch) || strobe_past_window);
  assign settled_d = settled || settles;
  assign use_new = cfg_i.switch_valid && (settled || from_switch || strobe_past_window);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settled_q <= 1'b0;
    end else begin
      settled_q <= settled_d;
    end
  end

  assign cfg_old   = cfg_i.patch_old[in_user_q.patch];
  assign cfg_new   = cfg_i.patch_new[in_user_q.patch];
  assign cfg_round = use_new ? cfg_new : cfg_old;

  // The unused pair mode value reads as OFF
  always_comb begin
    unique case (cfg_round.pair_mode)
      PAIR_AUTO:   cfg_pair_mode = PAIR_AUTO;
      PAIR_ALWAYS: cfg_pair_mode = PAIR_ALWAYS;
      default:     cfg_pair_mode = PAIR_OFF;
    endcase
  end

  // Fields used by other units
  logic unused_cfg;
  assign unused_cfg = ^{
    cfg_i.send_deadline,
    cfg_i.retry_horizon,
    cfg_i.key_interval,
    cfg_i.nak_wait,
    cfg_round.history_reset
  };

  // ---------------------------------------------------------------------------
  // Decision stage registers
  // ---------------------------------------------------------------------------

  logic                                 dec_beat_q;
  logic                                 dec_strobe_q;
  logic             [   KSC_WORD_W-1:0] dec_data_q;
  logic                                 dec_last_q;
  ksc_ingest_user_t                     dec_user_q;
  logic             [KSC_TX_TIME_W-1:0] dec_time_q;
  logic                                 dec_ctrl_enable_q;
  logic                                 dec_patch_enable_q;
  logic             [   KSC_DIST_W-1:0] dec_distance_q;
  ksc_comp_mode_e                       dec_comp_mode_q;
  logic                                 dec_use_new_q;
  ksc_pair_mode_e                       dec_pair_mode_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dec_beat_q         <= 1'b0;
      dec_strobe_q       <= 1'b0;
      dec_last_q         <= 1'b0;
      dec_user_q         <= '0;
      dec_time_q         <= '0;
      dec_ctrl_enable_q  <= 1'b0;
      dec_patch_enable_q <= 1'b0;
      dec_distance_q     <= '0;
      dec_comp_mode_q    <= COMP_AUTO;
      dec_use_new_q      <= 1'b0;
      dec_pair_mode_q    <= PAIR_OFF;
    end else begin
      dec_beat_q   <= in_beat_q;
      dec_strobe_q <= in_strobe_q;
      dec_time_q   <= in_time_q;
      if (in_beat_q) begin
        dec_last_q         <= in_last_q;
        dec_user_q         <= in_user_q;
        dec_ctrl_enable_q  <= cfg_i.enable;
        dec_patch_enable_q <= cfg_round.enable && ksc_distance_valid(cfg_round.distance);
        dec_distance_q     <= cfg_round.distance;
        dec_comp_mode_q    <= cfg_round.comp_mode;
        dec_use_new_q      <= use_new;
        dec_pair_mode_q    <= cfg_pair_mode;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_beat_q) begin
      dec_data_q <= in_data_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Round and history state
  // ---------------------------------------------------------------------------

  logic                                                   open_q;
  logic                                                   open_d;
  logic            [    KSC_PATCH_W-1:0]                  open_patch_q;
  logic            [    KSC_PATCH_W-1:0]                  open_patch_d;
  logic            [    KSC_ROUND_W-1:0]                  open_tag_q;
  logic            [    KSC_ROUND_W-1:0]                  open_tag_d;
  logic            [     KSC_BEAT_W-1:0]                  open_beat_q;
  logic            [     KSC_BEAT_W-1:0]                  open_beat_d;
  logic            [     KSC_DIST_W-1:0]                  open_distance_q;
  logic            [     KSC_DIST_W-1:0]                  open_distance_d;
  ksc_comp_mode_e                                         open_comp_mode_q;
  ksc_comp_mode_e                                         open_comp_mode_d;
  logic            [  KSC_TX_TIME_W-1:0]                  open_time_q;
  logic            [  KSC_TX_TIME_W-1:0]                  open_time_d;
  logic                                                   open_erasure_q;
  logic                                                   open_erasure_d;
  logic                                                   open_zero_q;
  logic                                                   open_zero_d;
  logic                                                   open_hist_bad_q;
  logic                                                   open_hist_bad_d;
  ksc_pair_mode_e                                         open_pair_mode_q;
  ksc_pair_mode_e                                         open_pair_mode_d;
  logic                                                   open_prev_data_q;
  logic                                                   open_prev_data_d;

  logic                                                   skip_q;
  logic                                                   skip_d;
  logic            [    KSC_PATCH_W-1:0]                  skip_patch_q;
  logic            [    KSC_PATCH_W-1:0]                  skip_patch_d;
  logic            [    KSC_ROUND_W-1:0]                  skip_tag_q;
  logic            [    KSC_ROUND_W-1:0]                  skip_tag_d;

  logic            [  KSC_TX_TIME_W-1:0]                  strobe_time_q;
  logic            [  KSC_TX_TIME_W-1:0]                  strobe_time_d;

  hist_state_e     [KSC_MAX_PATCHES-1:0]                  hist_state_q;
  hist_state_e     [KSC_MAX_PATCHES-1:0]                  hist_state_d;
  logic            [KSC_MAX_PATCHES-1:0][KSC_ROUND_W-1:0] next_tag_q;
  logic            [KSC_MAX_PATCHES-1:0][KSC_ROUND_W-1:0] next_tag_d;
  // History reset and first round after an enable that no round has used
  // yet, for rounds of the old version and for those of the new one
  logic            [KSC_MAX_PATCHES-1:0]                  reset_old_q;
  logic            [KSC_MAX_PATCHES-1:0]                  reset_old_d;
  logic            [KSC_MAX_PATCHES-1:0]                  reset_new_q;
  logic            [KSC_MAX_PATCHES-1:0]                  reset_new_d;
  logic            [KSC_MAX_PATCHES-1:0]                  enable_old_q;
  logic            [KSC_MAX_PATCHES-1:0]                  enable_old_d;
  logic            [KSC_MAX_PATCHES-1:0]                  enable_new_q;
  logic            [KSC_MAX_PATCHES-1:0]                  enable_new_d;
  logic            [KSC_MAX_PATCHES-1:0]                  commit_reset;
  logic            [KSC_MAX_PATCHES-1:0]                  commit_enable;
  // The event history holds the patch's last round as a DATA round
  logic            [KSC_MAX_PATCHES-1:0]                  data_held_q;
  logic            [KSC_MAX_PATCHES-1:0]                  data_held_d;

  // Per-beat results of the decision
  logic                                                   close_valid;
  ksc_event_beat_t                                        close_word;
  logic                                                   word_valid;
  ksc_event_beat_t                                        word_meta;
  logic                                                   word_zero;
  logic                                                   word_mask;
  logic            [                6:0]                  word_mask_bits;
  logic                                                   discard;
  logic            [  HistAddrWidth-1:0]                  hist_addr;

  // Working values
  logic                                                   beat_taken;
  logic                                                   skip_match;
  logic                                                   same_round;
  logic                                                   last_in_open;
  logic                                                   still_open;
  logic                                                   continues;
  logic            [     KSC_BEAT_W-1:0]                  beat_index;
  logic            [     KSC_BEAT_W-1:0]                  round_beats;
  logic            [     KSC_DIST_W-1:0]                  round_distance;
  logic                                                   round_erasure;
  logic                                                   round_zero;
  logic                                                   round_hist_bad;
  logic            [  KSC_TX_TIME_W-1:0]                  round_time;
  logic                                                   expect_last;
  logic                                                   round_ends;
  hist_state_e                                            patch_state;
  logic                                                   reset_pending;
  logic                                                   enable_pending;

  // What a commit asks of each patch, read from the versions it leaves
  always_comb begin
    for (int p = 0; p < KSC_MAX_PATCHES; p++) begin
      commit_reset[p] = cfg_i.patch_new[p].history_reset ||
          (cfg_i.patch_new[p].distance != cfg_i.patch_old[p].distance);
      commit_enable[p] = cfg_i.patch_new[p].enable &&
          ksc_distance_valid(cfg_i.patch_new[p].distance) &&
          !(cfg_i.patch_old[p].enable && ksc_distance_valid(cfg_i.patch_old[p].distance));
    end
  end

  // Beat that the decision takes, and whether it ends the open round with TLAST
  assign beat_taken = dec_beat_q && dec_ctrl_enable_q && dec_patch_enable_q;
  assign skip_match = skip_q && (dec_user_q.patch == skip_patch_q) &&
      (dec_user_q.round == skip_tag_q);
  assign same_round = (dec_user_q.patch == open_patch_q) && (dec_user_q.round == open_tag_q);
  assign last_in_open = beat_taken && !skip_match && open_q && same_round && dec_last_q;

  always_comb begin
    open_d                 = open_q;
    open_patch_d           = open_patch_q;
    open_tag_d             = open_tag_q;
    open_beat_d            = open_beat_q;
    open_distance_d        = open_distance_q;
    open_comp_mode_d       = open_comp_mode_q;
    open_time_d            = open_time_q;
    open_erasure_d         = open_erasure_q;
    open_zero_d            = open_zero_q;
    open_hist_bad_d        = open_hist_bad_q;
    open_pair_mode_d       = open_pair_mode_q;
    open_prev_data_d       = open_prev_data_q;
    skip_d                 = skip_q;
    skip_patch_d           = skip_patch_q;
    skip_tag_d             = skip_tag_q;
    strobe_time_d          = strobe_time_q;
    hist_state_d           = hist_state_q;
    next_tag_d             = next_tag_q;
    reset_old_d            = reset_old_q;
    reset_new_d            = reset_new_q;
    enable_old_d           = enable_old_q;
    enable_new_d           = enable_new_q;
    data_held_d            = data_held_q;

    close_valid            = 1'b0;
    close_word             = '0;
    word_valid             = 1'b0;
    word_meta              = '0;
    word_zero              = 1'b0;
    word_mask              = 1'b0;
    word_mask_bits         = 7'd64;
    discard                = 1'b0;
    hist_addr              = '0;

    continues              = 1'b0;
    beat_index             = '0;
    round_beats            = '0;
    round_distance         = '0;
    round_erasure          = 1'b0;
    round_zero             = 1'b0;
    round_hist_bad         = 1'b0;
    round_time             = dec_strobe_q ? dec_time_q : strobe_time_q;
    expect_last            = 1'b0;
    round_ends             = 1'b0;
    patch_state            = hist_state_q[dec_user_q.patch];
    reset_pending          = 1'b0;
    enable_pending         = 1'b0;

    // Closing word of the open round, filled in if the round ends without a beat
    close_word.patch       = open_patch_q;
    close_word.round       = open_tag_q;
    close_word.distance    = open_distance_q;
    close_word.comp_mode   = open_comp_mode_q;
    close_word.beat        = open_beat_q;
    close_word.last        = 1'b1;
    close_word.status      = ROUND_INCOMPLETE;
    close_word.strobe_time = open_time_q;
    close_word.pair_mode   = open_pair_mode_q;

    // Strobe while a round is open, unless this cycle's beat ends it with TLAST
    still_open             = open_q;
    if (dec_strobe_q) begin
      strobe_time_d = dec_time_q;
      if (open_q && !last_in_open) begin
        close_valid                = 1'b1;
        hist_state_d[open_patch_q] = HIST_INVALID;
        data_held_d[open_patch_q]  = 1'b0;
        still_open                 = 1'b0;
      end
    end
    open_d = still_open;

    if (dec_beat_q) begin
      if (!dec_ctrl_enable_q || !dec_patch_enable_q) begin
        discard = 1'b1;
      end else if (skip_match) begin
        // Rest of a round that lost its TLAST, up to the TLAST
        discard = 1'b1;
        if (dec_last_q) begin
          skip_d = 1'b0;
        end
      end else begin
        skip_d = 1'b0;
        continues = still_open && same_round;

        // Interleaved patch or tag
        if (still_open && !continues) begin
          close_valid                = 1'b1;
          hist_state_d[open_patch_q] = HIST_INVALID;
          data_held_d[open_patch_q]  = 1'b0;
        end

        if (continues) begin
          beat_index          = open_beat_q;
          round_distance      = open_distance_q;
          round_erasure       = open_erasure_q || dec_user_q.erasure;
          round_zero          = open_zero_q;
          round_hist_bad      = open_hist_bad_q;
          round_time          = open_time_q;
          word_meta.comp_mode = open_comp_mode_q;
          word_meta.pair_mode = open_pair_mode_q;
          word_meta.prev_data = open_prev_data_q;
        end else begin
          // First beat: history state after any close in this cycle
          if (close_valid && (open_patch_q == dec_user_q.patch)) begin
            patch_state = HIST_INVALID;
          end
          reset_pending = reset_old_q[dec_user_q.patch] ||
              (dec_use_new_q && reset_new_q[dec_user_q.patch]);
          enable_pending = enable_old_q[dec_user_q.patch] ||
              (dec_use_new_q && enable_new_q[dec_user_q.patch]);
          reset_old_d[dec_user_q.patch]  = 1'b0;
          enable_old_d[dec_user_q.patch] = 1'b0;
          if (dec_use_new_q) begin
            reset_new_d[dec_user_q.patch]  = 1'b0;
            enable_new_d[dec_user_q.patch] = 1'b0;
          end
          beat_index = '0;
          round_distance = dec_distance_q;
          round_erasure = dec_user_q.erasure;
          round_zero = reset_pending || (patch_state == HIST_RESET);
          round_hist_bad = !round_zero && ((patch_state == HIST_INVALID) ||
                             (next_tag_q[dec_user_q.patch] != dec_user_q.round));
          word_meta.comp_mode = dec_comp_mode_q;
          word_meta.pair_mode = dec_pair_mode_q;
          // A close of this patch in the same cycle makes the history bad
          word_meta.prev_data = data_held_q[dec_user_q.patch] && !round_zero &&
              !round_hist_bad && !enable_pending;
        end

        round_beats = ksc_beats(round_distance);
        expect_last = (beat_index == round_beats - 1'b1);
        round_ends = dec_last_q || expect_last;

        // Event word and history access
        word_valid = 1'b1;
        // A round with an unusable history is erased anyway. Taking zero
        // keeps unwritten history words out of the events.
        word_zero = round_zero || round_hist_bad;
        word_mask = expect_last;
        word_mask_bits = last_beat_bits(round_distance);
        hist_addr             = HistAddrWidth'(dec_user_q.patch) * HistAddrWidth'(KSC_MAX_BEATS)
                                  + HistAddrWidth'(beat_index);
        word_meta.patch = dec_user_q.patch;
        word_meta.round = dec_user_q.round;
        word_meta.distance = round_distance;
        word_meta.beat = beat_index;
        word_meta.first = !continues;
        word_meta.last = round_ends;
        word_meta.has_events = 1'b1;
        word_meta.strobe_time = round_time;

        if (round_ends) begin
          open_d = 1'b0;
          // A decided beat loaded begun_next_q with its own tag plus one
          next_tag_d[dec_user_q.patch] = begun_next_q;
          data_held_d[dec_user_q.patch] = 1'b0;
          if (dec_last_q != expect_last) begin
            word_meta.status = ROUND_INCOMPLETE;
            hist_state_d[dec_user_q.patch] = HIST_INVALID;
            if (!dec_last_q) begin
              skip_d       = 1'b1;
              skip_patch_d = dec_user_q.patch;
              skip_tag_d   = dec_user_q.round;
            end
          end else if (round_hist_bad) begin
            // A flagged round leaves the history invalid here too, so no
            // data is ever computed from results the readout distrusted.
            word_meta.status = ROUND_HISTORY;
            hist_state_d[dec_user_q.patch] = round_erasure ? HIST_INVALID : HIST_VALID;
          end else if (round_erasure) begin
            word_meta.status = ROUND_READOUT;
            hist_state_d[dec_user_q.patch] = HIST_INVALID;
          end else begin
            word_meta.status = ROUND_OK;
            word_meta.reset = round_zero;
            hist_state_d[dec_user_q.patch] = HIST_VALID;
            data_held_d[dec_user_q.patch] = 1'b1;
          end
        end else begin
          open_d           = 1'b1;
          open_patch_d     = dec_user_q.patch;
          open_tag_d       = dec_user_q.round;
          open_beat_d      = beat_index + 1'b1;
          open_distance_d  = round_distance;
          open_comp_mode_d = word_meta.comp_mode;
          open_time_d      = round_time;
          open_erasure_d   = round_erasure;
          open_zero_d      = round_zero;
          open_hist_bad_d  = round_hist_bad;
          open_pair_mode_d = word_meta.pair_mode;
          open_prev_data_d = word_meta.prev_data;
        end
      end
    end

    // A commit hands what the retired new version still owes to the old
    // one, because it stays due for the patch's first round from that
    // version's switch round on, whichever version that round picks. The
    // beat decided in the same cycle picked its version before the commit,
    // so its use is taken out first.
    if (cfg_i.commit) begin
      reset_old_d  = reset_old_d | reset_new_d;
      reset_new_d  = commit_reset;
      enable_old_d = enable_old_d | enable_new_d;
      enable_new_d = commit_enable;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q           <= 1'b0;
      open_patch_q     <= '0;
      open_tag_q       <= '0;
      open_beat_q      <= '0;
      open_distance_q  <= '0;
      open_comp_mode_q <= COMP_AUTO;
      open_time_q      <= '0;
      open_erasure_q   <= 1'b0;
      open_zero_q      <= 1'b0;
      open_hist_bad_q  <= 1'b0;
      open_pair_mode_q <= PAIR_OFF;
      open_prev_data_q <= 1'b0;
      skip_q           <= 1'b0;
      skip_patch_q     <= '0;
      skip_tag_q       <= '0;
      strobe_time_q    <= '0;
      hist_state_q     <= {KSC_MAX_PATCHES{HIST_RESET}};
      next_tag_q       <= '0;
      reset_old_q      <= '0;
      reset_new_q      <= '0;
      enable_old_q     <= '0;
      enable_new_q     <= '0;
      data_held_q      <= '0;
    end else begin
      open_q           <= open_d;
      open_patch_q     <= open_patch_d;
      open_tag_q       <= open_tag_d;
      open_beat_q      <= open_beat_d;
      open_distance_q  <= open_distance_d;
      open_comp_mode_q <= open_comp_mode_d;
      open_time_q      <= open_time_d;
      open_erasure_q   <= open_erasure_d;
      open_zero_q      <= open_zero_d;
      open_hist_bad_q  <= open_hist_bad_d;
      open_pair_mode_q <= open_pair_mode_d;
      open_prev_data_q <= open_prev_data_d;
      skip_q           <= skip_d;
      skip_patch_q     <= skip_patch_d;
      skip_tag_q       <= skip_tag_d;
      strobe_time_q    <= strobe_time_d;
      hist_state_q     <= hist_state_d;
      next_tag_q       <= next_tag_d;
      reset_old_q      <= reset_old_d;
      reset_new_q      <= reset_new_d;
      enable_old_q     <= enable_old_d;
      enable_new_q     <= enable_new_d;
      data_held_q      <= data_held_d;
    end
  end

  assign discard_o = discard;

  // ---------------------------------------------------------------------------
  // History RAMs and event stage
  // ---------------------------------------------------------------------------

  logic            out_close_q;
  ksc_event_beat_t out_close_word_q;
  logic            out_word_q;
  ksc_event_beat_t out_word;

  ksc_tx_ingest_history u_history (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .close_valid_i   (close_valid),
      .close_word_i    (close_word),
      .word_valid_i    (word_valid),
      .word_meta_i     (word_meta),
      .word_data_i     (dec_data_q),
      .word_zero_i     (word_zero),
      .word_mask_i     (word_mask),
      .word_mask_bits_i(word_mask_bits),
      .addr_i          (hist_addr),
      .close_valid_o   (out_close_q),
      .close_word_o    (out_close_word_q),
      .word_valid_o    (out_word_q),
      .word_o          (out_word)
  );

  // ---------------------------------------------------------------------------
  // Output queue, up to two pushes per cycle
  // ---------------------------------------------------------------------------

  ksc_event_beat_t                       queue_q       [QueueDepth];
  logic            [  QueuePtrWidth-1:0] queue_wptr_q;
  logic            [  QueuePtrWidth-1:0] queue_rptr_q;
  logic            [QueueCountWidth-1:0] queue_count_q;
  logic            [QueueCountWidth-1:0] queue_count_d;
  logic            [                1:0] push_count;
  logic                                  pop;
  logic            [QueueCountWidth+1:0] queue_need;
  logic            [                1:0] slots_pending;
  logic            [  QueuePtrWidth-1:0] queue_wptr_next;
  logic            [  QueuePtrWidth-1:0] queue_wptr_d;
  logic            [  QueuePtrWidth-1:0] queue_rptr_d;

  logic                                  queue_empty;

  assign push_count = {1'b0, out_close_q} + {1'b0, out_word_q};
  assign queue_empty = queue_count_q == '0;
  assign pop = evt_valid_o && evt_ready_i;
  assign queue_count_d = queue_count_q + QueueCountWidth'(push_count) - QueueCountWidth'(pop);

  // Keep TREADY high only while every slot in flight, one more beat and a
  // closing strobe still fit. The decision stage pushes its words a cycle
  // after queue_count_d, so it is in flight too.
  assign slots_pending = {1'b0, dec_beat_q || dec_strobe_q} +
                         {1'b0, in_beat_q || in_strobe_q} +
                         {1'b0, accept || round_strobe_i};
  assign queue_need = (QueueCountWidth + 2)'(queue_count_d) +
                      (QueueCountWidth + 2)'(WordsPerSlot * slots_pending) +
                      (QueueCountWidth + 2)'(WordsPerSlot + StrobeReserve);

  // Pointers wrap at the queue depth
  function automatic logic [QueuePtrWidth-1:0] queue_step(input logic [QueuePtrWidth-1:0] pointer,
                                                          input logic [1:0] count);
    logic [QueuePtrWidth:0] sum;
    sum = {1'b0, pointer} + (QueuePtrWidth + 1)'(count);
    return (sum >= (QueuePtrWidth + 1)'(QueueDepth)) ?
        QueuePtrWidth'(sum - (QueuePtrWidth + 1)'(QueueDepth)) : QueuePtrWidth'(sum);
  endfunction

  assign queue_wptr_next = queue_step(queue_wptr_q, 2'd1);
  assign queue_wptr_d = queue_step(queue_wptr_q, push_count);
  assign queue_rptr_d = queue_step(queue_rptr_q, {1'b0, pop});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_wptr_q  <= '0;
      queue_rptr_q  <= '0;
      queue_count_q <= '0;
      stall_q       <= 1'b0;
    end else begin
      queue_wptr_q  <= queue_wptr_d;
      queue_rptr_q  <= queue_rptr_d;
      queue_count_q <= queue_count_d;
      stall_q       <= queue_need > (QueueCountWidth + 2)'(QueueDepth);
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_close_q) begin
      queue_q[queue_wptr_q] <= out_close_word_q;
    end
    if (out_word_q) begin
      queue_q[out_close_q ? queue_wptr_next : queue_wptr_q] <= out_word;
    end
  end

  // An empty queue offers the first word it takes in this cycle
  always_comb begin
    evt_valid_o = !queue_empty || push_count != '0;
    if (!queue_empty) begin
      evt_o = queue_q[queue_rptr_q];
    end else if (out_close_q) begin
      evt_o = out_close_word_q;
    end else begin
      evt_o = out_word;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `KSC_ASSERT_KNOWN(InputsKnown, {s_axis_tvalid_i, round_strobe_i, evt_ready_i})
  `KSC_ASSERT_KNOWN(OutputsKnown, {s_axis_tready_o, evt_valid_o, discard_o})
  `KSC_ASSERT(EventHeld, evt_valid_o && !evt_ready_i |=> evt_valid_o && $stable(evt_o))
  `KSC_ASSERT(EventKnown, evt_valid_o |-> !$isunknown(evt_o))
  `KSC_ASSERT(QueueNoOverflow,
              queue_count_q + QueueCountWidth'(push_count) <= QueueCountWidth'(QueueDepth))
  `KSC_ASSERT(BeatInRound, word_valid |-> word_meta.beat < ksc_beats(word_meta.distance))
  `KSC_ASSERT(ContinueNeedsOpen, word_valid && !word_meta.first |-> open_q)
  `KSC_ASSERT(CloseNeedsOpen, close_valid |-> open_q)
  `KSC_ASSERT(OpenBeatBound, open_q |-> open_beat_q < ksc_beats(open_distance_q))
  `KSC_ASSERT(OpenDistanceValid, open_q |-> ksc_distance_valid(open_distance_q))
  `KSC_ASSERT(PrevDataNeedsHistory, word_valid && word_meta.prev_data |-> !word_zero)
  `KSC_ASSERT(PrevDataWholeRound,
              word_valid && !word_meta.first |-> word_meta.prev_data == open_prev_data_q)
  `KSC_ASSERT(SettledNeedsSwitch, settled_q |-> cfg_i.switch_valid)
  `KSC_ASSERT(SettledPicksNew, dec_beat_q && settled_q |-> dec_use_new_q)
  `KSC_ASSERT(NewFromSwitchRound, in_beat_q && cfg_i.switch_valid && from_switch |-> use_new)
  `KSC_ASSERT(BegunFollowsDecidedBeat, dec_beat_q |-> begun_next_q == dec_user_q.round + 1'b1)
  `KSC_ASSERT(NearSwitchRange,
              in_beat_q |-> near_switch == (KSC_ROUND_W'(in_user_q.round - cfg_i.switch_round) < 4))
  `KSC_ASSERT(QueuePointersInRange,
              (queue_wptr_q < QueuePtrWidth'(QueueDepth)) && (queue_rptr_q < QueuePtrWidth'(QueueDepth)))
  `KSC_ASSERT(QueueNoUnderflow, pop |-> !queue_empty || push_count != '0)
  `KSC_COVER(SettledPastHalfRange, in_beat_q && settled && !from_switch)
  `KSC_COVER(SettledByStrobeAlone, strobe_past_window && !in_beat_q && !settled_q)
  `KSC_COVER(QueueNearFull, queue_count_q >= QueueCountWidth'(QueueDepth - 1))
  `KSC_COVER(StrobeOnLastBeat, dec_strobe_q && last_in_open)
  `KSC_COVER(PrevDataRound, word_valid && word_meta.first && word_meta.prev_data)
  `KSC_COVER(PrevDataEnableCleared, word_valid && enable_pending && data_held_q[dec_user_q.patch])
  `KSC_COVER(ResetCarried, word_valid && word_meta.first && reset_old_q[dec_user_q.patch])

`ifndef SYNTHESIS
  // Output words form whole rounds: first opens, last closes, nothing between rounds
  logic                   mon_open_q;
  logic [KSC_PATCH_W-1:0] mon_patch_q;
  logic [KSC_ROUND_W-1:0] mon_round_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mon_open_q  <= 1'b0;
      mon_patch_q <= '0;
      mon_round_q <= '0;
    end else if (pop) begin
      mon_open_q  <= !evt_o.last;
      mon_patch_q <= evt_o.patch;
      mon_round_q <= evt_o.round;
    end
  end

  `KSC_ASSERT(WordOpensRound, pop && !mon_open_q |-> evt_o.first && evt_o.has_events)
  logic mon_same_round;
  assign mon_same_round = (evt_o.patch == mon_patch_q) && (evt_o.round == mon_round_q);

  `KSC_ASSERT(WordInOpenRound, pop && mon_open_q |-> !evt_o.first && mon_same_round)
`endif

endmodule
