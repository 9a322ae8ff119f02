// Readout-chain driver of one link: measurement beats with backpressure, and the ingest dump
module tb_ksc_ingest
  import tb_ksc_pkg::*;
#(
  parameter int unsigned LINK = 0
) (
  input  logic        clk_i,
  input  longint      cycle_i,
  output logic        tvalid_o,
  input  logic        tready_i,
  output logic [63:0] tdata_o,
  output logic        tlast_o,
  output logic [20:0] tuser_o
);

  typedef struct {
    longint      strobe;
    int          patch;
    int          tag;
    bit          erasure;
    bit          last;
    logic [63:0] data;
  } beat_t;

  tb_ksc_case scenario;
  beat_t      plan[$];
  int         next_beat;
  int         ingest_fd;
  bit         active;
  bit         probing;
  int         taken;
  int         skipped;
  int         probes;

  initial begin
    scenario = get_case();
    active = LINK < scenario.links;
    next_beat = 0;
    probing = 0;
    taken = 0;
    skipped = 0;
    probes = 0;
    tvalid_o = 1'b0;
    tdata_o = '0;
    tlast_o = 1'b0;
    tuser_o = '0;
    if (active) begin
      load_plan();
      ingest_fd = $fopen(scenario.path($sformatf("dump_ingest_%0d.txt", LINK)), "w");
      if (ingest_fd == 0) begin
        $fatal(1, "tb: can't write the ingest dump of link %0d", LINK);
      end
    end
  end

  function automatic void load_plan();
    int fd;
    int number;
    string line;
    string fields[$];
    beat_t beat;
    longint previous;
    longint patch;
    longint tag;
    longint erasure;
    longint last;

    fd = $fopen(scenario.path($sformatf("beats_%0d.txt", LINK)), "r");
    if (fd == 0) begin
      $fatal(1, "tb: can't open %s", scenario.path($sformatf("beats_%0d.txt", LINK)));
    end
    number = 0;
    previous = 0;
    while (tb_ksc_case::read_line(fd, line)) begin
      number++;
      split(line, fields);
      if (fields.size() != 6 || !parse_decimal(fields[0], beat.strobe) || !parse_decimal(fields[1], patch)
          || !parse_decimal(fields[2], tag) || !parse_decimal(fields[3], erasure)
          || !parse_decimal(fields[4], last) || fields[5].len() != 16 || !parse_hex(fields[5], beat.data)) begin
        $fatal(1, "tb: beats_%0d.txt:%0d can't be parsed: '%s'", LINK, number, line);
      end
      beat.patch = int'(patch);
      beat.tag = int'(tag);
      if (beat.strobe < previous || beat.strobe >= scenario.strobes || beat.patch < 0
          || beat.patch > 15 || beat.tag < 0 || beat.tag > 16'hFFFF || !(erasure inside {0, 1})
          || !(last inside {0, 1})) begin
        $fatal(1, "tb: beats_%0d.txt:%0d has a field out of range: '%s'", LINK, number, line);
      end
      previous = beat.strobe;
      beat.erasure = erasure[0];
      beat.last = last[0];
      plan.push_back(beat);
    end
    $fclose(fd);
  endfunction

  // A beat may go out once its own strobe has pulsed in an earlier cycle
  function automatic bit ready_to_send(int index, longint cycle);
    return scenario.strobes_by(cycle - 1) > plan[index].strobe;
  endfunction

  // Skipped: a later strobe has pulsed, or the transmitter is in reset
  function automatic bit to_skip(int index, longint cycle);
    return ready_to_send(index, cycle)
        && (scenario.strobes_by(cycle) > plan[index].strobe + 1 || scenario.tx_down(LINK, cycle));
  endfunction

  always @(posedge clk_i) begin
    longint cycle;
    longint next_cycle;
    bit     handshake;
    beat_t  beat;

    cycle = cycle_i;
    next_cycle = cycle + 1;
    if (active) begin
      handshake = (tvalid_o === 1'b1) && (tready_i === 1'b1);
      if (tvalid_o === 1'b1 && $isunknown(tready_i)) begin
        fail($sformatf("cycle %0d: s_axis_tready_o of link %0d is unknown", cycle, LINK));
      end
      if (tready_i === 1'b1 && scenario.tx_down(LINK, cycle) && scenario.tx_down(LINK, cycle - 1)
          && scenario.settled(cycle)) begin
        fail($sformatf("cycle %0d: s_axis_tready_o of link %0d is high while the transmitter is in reset",
                       cycle, LINK));
      end

      // Every port works from the first cycle after the synchronized release
      if (scenario.tx_first(LINK, cycle) && !handshake) begin
        fail($sformatf("cycle %0d: the beat offered to link %0d in the first cycle after its reset was not taken",
                       cycle, LINK));
      end

      if (handshake) begin
        if (probing) begin
          probing = 0;
        end else begin
          beat = plan[next_beat];
          $fwrite(ingest_fd, "%0d %0d %0d %0d %0d %016h\n", cycle, beat.patch, beat.tag, beat.erasure,
                  beat.last, beat.data);
          next_beat++;
          taken++;
        end
        tvalid_o <= 1'b0;
      end

      // Next beat, unless one is still waiting to be taken
      if (handshake || tvalid_o !== 1'b1) begin
        while (next_beat < plan.size() && to_skip(next_beat, next_cycle)) begin
          next_beat++;
          skipped++;
        end
        if (next_beat < plan.size() && ready_to_send(next_beat, next_cycle)
            && !scenario.tx_down(LINK, next_cycle)) begin
          beat = plan[next_beat];
          tvalid_o <= 1'b1;
          tdata_o <= beat.data;
          tlast_o <= beat.last;
          tuser_o <= {beat.erasure, beat.patch[3:0], beat.tag[15:0]};
        end else if (scenario.tx_first(LINK, next_cycle)) begin
          // Nothing is due, so a probe beat checks the first cycle; with CTRL clear it is discarded
          probing = 1;
          probes++;
          tvalid_o <= 1'b1;
          tdata_o <= '0;
          tlast_o <= 1'b1;
          tuser_o <= '0;
        end
      end
    end
  end

  final begin
    if (active) begin
      $fclose(ingest_fd);
      $display("tb: link %0d ingest: %0d beats taken, %0d skipped, %0d left, %0d probe beats", LINK, taken,
               skipped, plan.size() - next_beat, probes);
    end
  end

endmodule
