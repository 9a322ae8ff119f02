// Channel of one link: lane delays and skew, bit flips and losses, and the lane dumps
module tb_ksc_channel
  import tb_ksc_pkg::*;
#(
  parameter int unsigned LINK = 0
) (
  input  logic            clk_i,
  input  longint          cycle_i,
  input  logic [1:0][7:0] tx_word_i,
  output logic [1:0][7:0] rx_word_o,
  output logic [1:0]      rx_valid_o,
  input  logic [7:0]      ret_word_i,
  output logic [7:0]      ret_rx_word_o,
  output logic            ret_rx_valid_o
);

  localparam int unsigned DEPTH = 4096;
  localparam int unsigned RETURN = 2;

  tb_ksc_case scenario;
  bit         dumping;
  int         lane_tx_fd;
  int         lane_rx_fd;
  int         ret_tx_fd;
  int         ret_rx_fd;
  int         next_event;
  longint     delay[3];

  // Index 0 and 1 are the forward lanes, 2 the return lane
  logic [8:0] line_q[3][DEPTH];
  bit         loss_q[3];
  bit         loss_valid_q[3];

  initial begin
    scenario = get_case();
    dumping = LINK < scenario.links;
    delay[0] = scenario.fwd_delay[LINK];
    delay[1] = scenario.fwd_delay[LINK] + scenario.fwd_skew[LINK];
    delay[RETURN] = scenario.ret_delay[LINK];
    if (delay[1] >= DEPTH || delay[RETURN] >= DEPTH) begin
      $fatal(1, "tb: channel delay of link %0d is beyond the delay line", LINK);
    end
    next_event = 0;
    for (int lane = 0; lane < 3; lane++) begin
      loss_q[lane] = 0;
      loss_valid_q[lane] = 1;
    end
    rx_word_o = '1;
    rx_valid_o = '1;
    ret_rx_word_o = '1;
    ret_rx_valid_o = 1'b1;
    if (dumping) begin
      lane_tx_fd = $fopen(scenario.path($sformatf("dump_lane_tx_%0d.txt", LINK)), "w");
      lane_rx_fd = $fopen(scenario.path($sformatf("dump_lane_rx_%0d.txt", LINK)), "w");
      ret_tx_fd = $fopen(scenario.path($sformatf("dump_ret_tx_%0d.txt", LINK)), "w");
      ret_rx_fd = $fopen(scenario.path($sformatf("dump_ret_rx_%0d.txt", LINK)), "w");
      if (lane_tx_fd == 0 || lane_rx_fd == 0 || ret_tx_fd == 0 || ret_rx_fd == 0) begin
        $fatal(1, "tb: can't write the lane dumps of link %0d", LINK);
      end
    end
  end

  function automatic logic [8:0] arrival(int lane, longint cycle);
    longint source;
    source = cycle - delay[lane];
    if (source < 0) begin
      return 9'h1FF;
    end
    return line_q[lane][source % DEPTH];
  endfunction

  always @(posedge clk_i) begin
    logic [7:0] flip[3];
    logic [7:0] word[3];
    logic [8:0] entering;
    logic [8:0] lane0;
    logic [8:0] lane1;
    logic [8:0] back;
    longint cycle;
    tb_event_t entry;
    int channel;

    cycle = cycle_i;
    for (int lane = 0; lane < 3; lane++) begin
      flip[lane] = '0;
    end

    // Events on the words entering in this cycle
    while (next_event < scenario.events.size() && scenario.events[next_event].cycle <= cycle) begin
      entry = scenario.events[next_event];
      next_event++;
      if (entry.cycle != cycle || entry.link != LINK || entry.kind > EV_LOSS_END) begin
        continue;
      end
      channel = entry.dir ? RETURN : entry.lane;
      case (entry.kind)
        EV_FLIP: flip[channel] ^= entry.arg[7:0];
        EV_LOSS_BEGIN: begin
          loss_q[channel] = 1;
          loss_valid_q[channel] = entry.arg[0];
        end
        default: loss_q[channel] = 0;
      endcase
    end

    // Words into the channel, idle before the first edge of a random initial state
    word[0] = tx_word_i[0];
    word[1] = tx_word_i[1];
    word[RETURN] = ret_word_i;
    if (!scenario.settled(cycle)) begin
      word = '{8'hFF, 8'hFF, 8'hFF};
    end
    for (int lane = 0; lane < 3; lane++) begin
      entering = {1'b1, word[lane] ^ flip[lane]};
      if (loss_q[lane]) begin
        entering = {loss_valid_q[lane], 8'h00};
      end
      line_q[lane][cycle % DEPTH] = entering;
    end

    // Words out of the channel in the next cycle
    lane0 = arrival(0, cycle + 1);
    lane1 = arrival(1, cycle + 1);
    back = arrival(RETURN, cycle + 1);
    rx_word_o <= {lane1[7:0], lane0[7:0]};
    rx_valid_o <= {lane1[8], lane0[8]};
    ret_rx_word_o <= back[7:0];
    ret_rx_valid_o <= back[8];

    // Dumps of this cycle
    if (dumping && scenario.settled(cycle)) begin
      if (tx_word_i !== 16'hFFFF) begin
        $fwrite(lane_tx_fd, "%0d %04h\n", cycle, tx_word_i);
      end
      if (rx_word_o !== 16'hFFFF || rx_valid_o !== 2'b11) begin
        $fwrite(lane_rx_fd, "%0d %04h %0d\n", cycle, rx_word_o, rx_valid_o);
      end
      if (ret_word_i !== 8'hFF) begin
        $fwrite(ret_tx_fd, "%0d %02h\n", cycle, ret_word_i);
      end
      if (ret_rx_word_o !== 8'hFF || ret_rx_valid_o !== 1'b1) begin
        $fwrite(ret_rx_fd, "%0d %02h %0d\n", cycle, ret_rx_word_o, ret_rx_valid_o);
      end
    end

    // Known values, and idle words while a build is held in reset
    if (cycle > 0) begin
      if ($isunknown(tx_word_i)) begin
        fail($sformatf("cycle %0d: phy_tx_data_o of link %0d is unknown (%h)", cycle, LINK, tx_word_i));
      end else if (scenario.tx_down(LINK, cycle) && scenario.tx_down(LINK, cycle - 1)
                   && tx_word_i != 16'hFFFF) begin
        fail($sformatf("cycle %0d: link %0d lanes carry %04h while the transmitter is in reset",
                       cycle, LINK, tx_word_i));
      end
      if ($isunknown(ret_word_i)) begin
        fail($sformatf("cycle %0d: return-lane word of link %0d is unknown (%h)", cycle, LINK, ret_word_i));
      end else if (scenario.rx_down(cycle) && scenario.rx_down(cycle - 1) && ret_word_i != 8'hFF) begin
        fail($sformatf("cycle %0d: return lane of link %0d carries %02h while the receiver is in reset",
                       cycle, LINK, ret_word_i));
      end
    end
  end

  final begin
    if (dumping) begin
      $fclose(lane_tx_fd);
      $fclose(lane_rx_fd);
      $fclose(ret_tx_fd);
      $fclose(ret_rx_fd);
    end
  end

endmodule
