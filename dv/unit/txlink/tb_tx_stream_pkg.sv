// Patch round outcomes by the measurement stream's rules, from the beats and strobes at the ports
package tb_tx_stream_pkg;
  import ksc_pkg::*;

  localparam int unsigned TB_STREAM_PATCHES = 16;
  localparam int unsigned TB_STREAM_BITS = 640;

  typedef enum int {
    TB_HISTORY_RESET,
    TB_HISTORY_VALID,
    TB_HISTORY_INVALID
  } tb_history_e;

  // One patch round as the rules close it. Events are zero above n and in erasures.
  typedef struct {
    int unsigned patch;
    int unsigned tag;
    int unsigned code;
    ksc_round_status_e status;
    bit reset;
    logic [TB_STREAM_BITS-1:0] events;
    int unsigned beats;
    longint unsigned first_cycle;
    longint unsigned last_cycle;
    longint unsigned close_cycle;
    longint unsigned reference;
    bit has_reference;
    // Closed by its own TLAST beat
    bit whole;
  } tb_stream_round_t;

  function automatic int unsigned tb_stabilizers(input int unsigned code);
    return (2 * code + 1) * (2 * code + 1) - 1;
  endfunction

  function automatic int unsigned tb_beats_of(input int unsigned code);
    return (tb_stabilizers(code) + 63) / 64;
  endfunction

  function automatic logic [TB_STREAM_BITS-1:0] tb_stabilizer_bits(input int unsigned code);
    logic [TB_STREAM_BITS-1:0] mask;
    mask = '0;
    for (int i = 0; i < int'(tb_stabilizers(code)); i++) mask[i] = 1'b1;
    return mask;
  endfunction

  class tb_stream_model;
    // Configuration in force for every tag the testbench sends
    bit stream_enable;
    bit patch_enable[TB_STREAM_PATCHES];
    int unsigned patch_code[TB_STREAM_PATCHES];

    tb_history_e history[TB_STREAM_PATCHES];
    int unsigned previous_tag[TB_STREAM_PATCHES];
    logic [TB_STREAM_BITS-1:0] results[TB_STREAM_PATCHES];

    bit open;
    tb_stream_round_t current;
    logic [TB_STREAM_BITS-1:0] words;
    bit flagged;
    bit discarding;
    int unsigned discard_patch;
    int unsigned discard_tag;
    longint unsigned last_strobe;
    bit any_strobe;

    // Closed rounds in order, taken by the testbench
    tb_stream_round_t rounds[$];

    int unsigned beats_taken;
    int unsigned strobes;
    int unsigned discarded;
    int unsigned cut_by_strobe;
    int unsigned cut_by_beat;
    // Strobe cuts whose cycle also took a beat that opens the next round
    int unsigned cut_with_beat;
    int unsigned early_last;
    int unsigned missing_last;
    int unsigned closed[4];
    // First beat of another patch after a strobe cut with a beat in its cycle, by cycles after it
    int unsigned after_cut[int unsigned];
    longint unsigned cut_cycle;
    int unsigned cut_patch;
    bit cut_watch;

    function new();
      stream_enable = 1'b0;
      for (int p = 0; p < TB_STREAM_PATCHES; p++) begin
        patch_enable[p] = 1'b0;
        patch_code[p] = 0;
        history[p] = TB_HISTORY_RESET;
        previous_tag[p] = 0;
        results[p] = '0;
      end
      open = 1'b0;
      discarding = 1'b0;
      any_strobe = 1'b0;
      last_strobe = 0;
      beats_taken = 0;
      strobes = 0;
      discarded = 0;
      cut_by_strobe = 0;
      cut_by_beat = 0;
      cut_with_beat = 0;
      early_last = 0;
      missing_last = 0;
      closed = '{0, 0, 0, 0};
      cut_cycle = 0;
      cut_patch = 0;
      cut_watch = 1'b0;
    endfunction

    function void set_patch(input int unsigned patch, input bit enable, input int unsigned code);
      patch_enable[patch] = enable;
      patch_code[patch] = code;
    endfunction

    // Rules 2 to 5 for the open round
    function void close(input longint unsigned cycle, input bit incomplete);
      tb_stream_round_t round;
      logic [TB_STREAM_BITS-1:0] mask;
      int unsigned patch;
      round = current;
      patch = round.patch;
      mask = tb_stabilizer_bits(round.code);
      round.reset = 1'b0;
      round.events = '0;
      round.close_cycle = cycle;
      round.whole = !incomplete;
      if (incomplete) begin
        round.status = ROUND_INCOMPLETE;
        history[patch] = TB_HISTORY_INVALID;
      end else begin
        if (history[patch] == TB_HISTORY_INVALID || (history[patch] == TB_HISTORY_VALID
            && round.tag != (previous_tag[patch] + 1) % 65536)) begin
          round.status = ROUND_HISTORY;
          history[patch] = flagged ? TB_HISTORY_INVALID : TB_HISTORY_VALID;
        end else if (flagged) begin
          round.status = ROUND_READOUT;
          history[patch] = TB_HISTORY_INVALID;
        end else begin
          round.status = ROUND_OK;
          round.reset = history[patch] == TB_HISTORY_RESET;
          round.events = (words ^ (round.reset ? '0 : results[patch])) & mask;
          history[patch] = TB_HISTORY_VALID;
        end
        results[patch] = words & mask;
        previous_tag[patch] = round.tag;
      end
      closed[round.status]++;
      rounds.push_back(round);
      open = 1'b0;
    endfunction

    // One cycle at the ports: the strobe and the beat taken in it, if any
    function void step(input longint unsigned cycle, input bit strobe, input bit beat,
                       input logic [63:0] data, input bit last, input ksc_ingest_user_t user);
      int unsigned cuts;
      if (cut_watch && beat && user.patch != cut_patch) begin
        int unsigned after;
        after = int'(cycle - cut_cycle);
        after_cut[after] = after_cut.exists(after) ? after_cut[after] + 1 : 1;
        cut_watch = 1'b0;
      end

      cuts = cut_with_beat;
      apply(cycle, strobe, beat, data, last, user);
      if (cut_with_beat != cuts) begin
        cut_cycle = cycle;
        cut_patch = user.patch;
        cut_watch = 1'b1;
      end
    endfunction

    function int unsigned cuts_after(input int unsigned after);
      return after_cut.exists(after) ? after_cut[after] : 0;
    endfunction

    function string cut_summary();
      string text;
      text = "";
      foreach (after_cut[after]) text = {text, $sformatf(" %0d:%0d", after, after_cut[after])};
      return text;
    endfunction

    // Rules 1 to 5 for one cycle
    function void apply(input longint unsigned cycle, input bit strobe, input bit beat,
                        input logic [63:0] data, input bit last, input ksc_ingest_user_t user);
      bit same_round;
      bit usable;
      usable = beat && stream_enable && patch_enable[user.patch];
      same_round = open && usable && user.patch == current.patch && user.round == current.tag;

      // A strobe with the TLAST beat of the open round leaves that round whole
      if (strobe) begin
        strobes++;
        if (open && !(same_round && last)) begin
          cut_by_strobe++;
          if (usable) cut_with_beat++;
          close(cycle, 1'b1);
          same_round = 1'b0;
        end
        last_strobe = cycle;
        any_strobe = 1'b1;
      end
      if (!beat) return;
      beats_taken++;

      // Discarded beats end no round
      if (!usable) begin
        discarded++;
        return;
      end
      if (discarding) begin
        if (user.patch == discard_patch && user.round == discard_tag) begin
          discarded++;
          if (last) discarding = 1'b0;
          return;
        end
        discarding = 1'b0;
      end

      if (open && !same_round) begin
        cut_by_beat++;
        close(cycle, 1'b1);
      end
      if (!open) begin
        open = 1'b1;
        current.status = ROUND_INCOMPLETE;
        current.reset = 1'b0;
        current.events = '0;
        current.beats = 0;
        current.close_cycle = 0;
        current.whole = 1'b0;
        current.patch = user.patch;
        current.tag = user.round;
        current.code = patch_code[user.patch];
        current.first_cycle = cycle;
        current.reference = last_strobe;
        current.has_reference = any_strobe;
        words = '0;
        flagged = 1'b0;
      end
      words[64*current.beats+:64] = data;
      current.beats++;
      current.last_cycle = cycle;
      flagged = flagged || user.erasure;

      if (last && current.beats < tb_beats_of(current.code)) begin
        early_last++;
        close(cycle, 1'b1);
      end else if (current.beats == tb_beats_of(current.code)) begin
        if (!last) begin
          missing_last++;
          discarding = 1'b1;
          discard_patch = current.patch;
          discard_tag = current.tag;
        end
        close(cycle, !last);
      end
    endfunction

    function string summary();
      return $sformatf(
          "%0d beats, %0d strobes, rounds DATA %0d READOUT %0d INCOMPLETE %0d HISTORY %0d; cut by a strobe %0d (%0d with a beat in its cycle), by a beat %0d, early TLAST %0d, missing TLAST %0d, %0d beats discarded",
          beats_taken, strobes, closed[ROUND_OK], closed[ROUND_READOUT], closed[ROUND_INCOMPLETE],
          closed[ROUND_HISTORY], cut_by_strobe, cut_with_beat, cut_by_beat, early_last, missing_last,
          discarded);
    endfunction
  endclass

endpackage
