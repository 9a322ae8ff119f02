// Stand-in for the receiver in a transmit-only run. It answers the forwarding registers on APB and
// sends markers, WRITE and LANE messages on each return lane, so the transmitters can be configured.
// It does not read the forward lanes, so a forwarded write counts as acknowledged after a fixed time.
module tb_ksc_tx_host
  import tb_ksc_pkg::*;
#(
  parameter int unsigned NUM_LINKS = 8
) (
  input  logic                      clk_i,
  input  longint                    cycle_i,
  input  logic [11:0]               paddr_i,
  input  logic                      psel_i,
  input  logic                      penable_i,
  input  logic                      pwrite_i,
  input  logic [31:0]               pwdata_i,
  output logic [31:0]               prdata_o,
  output logic                      pready_o,
  output logic                      pslverr_o,
  output logic [NUM_LINKS-1:0][7:0] ret_word_o
);

  localparam logic [11:0] REG_LANE_ALLOW = 12'h01C;
  localparam logic [11:0] FWD_BASE = 12'h400;
  localparam logic [7:0] MSG_WRITE = 8'h02;
  localparam logic [7:0] MSG_LANE = 8'h03;
  localparam int unsigned BLOCK_WORDS = 256;
  localparam int unsigned MARKER_BYTES = 4;
  localparam int unsigned RESTART_BLOCKS = 8;
  localparam int unsigned LOCK_BLOCKS = 4;
  // Time we allow the transmitter to apply a write and answer it
  localparam longint ACK_MARGIN = 700;

  tb_ksc_case  scenario;
  logic [31:0] fwd_data_q[NUM_LINKS];
  logic [7:0]  fwd_addr_q[NUM_LINKS];
  logic [7:0]  tag_q[NUM_LINKS];
  longint      ack_at_q[NUM_LINKS];
  logic [7:0]  message_q[NUM_LINKS][$];
  logic [1:0]  wanted_q[NUM_LINKS];
  bit          lane_set_q;
  longint      word_q[NUM_LINKS];

  initial begin
    scenario = get_case();
    prdata_o = '0;
    pready_o = 1'b0;
    pslverr_o = 1'b0;
    ret_word_o = '1;
    clear();
    if (crc8_byte(crc8_byte(crc8_byte(8'h00, 8'hF6), 8'h60), 8'h00) != 8'hE4
        || crc8_byte(crc8_byte(8'h00, 8'h01), 8'h05) != 8'h0E) begin
      $fatal(1, "tb: CRC-8 helper does not match the marker and NAK examples");
    end
  end

  function automatic void clear();
    lane_set_q = 0;
    for (int link = 0; link < NUM_LINKS; link++) begin
      fwd_data_q[link] = '0;
      fwd_addr_q[link] = '0;
      tag_q[link] = '0;
      ack_at_q[link] = 0;
      message_q[link].delete();
      wanted_q[link] = 2'b11;
      word_q[link] = 0;
    end
  endfunction

  function automatic void send(int link, logic [7:0] bytes[$]);
    logic [7:0] check;
    check = '0;
    foreach (bytes[i]) begin
      check = crc8_byte(check, bytes[i]);
      message_q[link].push_back(bytes[i]);
    end
    message_q[link].push_back(check);
  endfunction

  function automatic logic [31:0] read_value(logic [11:0] addr, longint cycle, output logic err);
    int link;
    err = 0;
    link = (addr - FWD_BASE) / 16;
    if (addr < FWD_BASE || link >= NUM_LINKS) begin
      err = 1;
      return '0;
    end
    case (addr[3:0])
      4'h0: return fwd_data_q[link];
      4'h4: return {24'h0, fwd_addr_q[link]};
      4'h8: return {12'h0, 4'd1, tag_q[link], 6'h0, tag_q[link] != 0 && cycle >= ack_at_q[link],
                    cycle < ack_at_q[link]};
      // Return lane reported locked once a few blocks have had time to arrive
      4'hC: return (word_q[link] >= LOCK_BLOCKS * BLOCK_WORDS + scenario.ret_delay[link]) ? 32'h2 : 32'h0;
      default: begin
        err = 1;
        return '0;
      end
    endcase
  endfunction

  function automatic logic write_value(logic [11:0] addr, logic [31:0] data, longint cycle);
    int link;
    link = (addr - FWD_BASE) / 16;
    if (addr == REG_LANE_ALLOW) begin
      for (int index = 0; index < NUM_LINKS; index++) begin
        wanted_q[index] = data[2*index+:2];
      end
      lane_set_q = 1;
      return 0;
    end
    if (addr < FWD_BASE || link >= NUM_LINKS) begin
      return 1;
    end
    case (addr[3:0])
      4'h0: fwd_data_q[link] = data;
      4'h4: begin
        if (write_error(addr, cycle)) begin
          return 1;
        end
        fwd_addr_q[link] = data[7:0];
        tag_q[link] = tag_q[link] + 8'd1;
        send(link, '{MSG_WRITE, tag_q[link], data[7:0], fwd_data_q[link][7:0], fwd_data_q[link][15:8],
                     fwd_data_q[link][23:16], fwd_data_q[link][31:24]});
        ack_at_q[link] = cycle + message_q[link].size() + BLOCK_WORDS + scenario.ret_delay[link]
                       + scenario.fwd_delay[link] + ACK_MARGIN;
      end
      default: return 1;
    endcase
    return 0;
  endfunction

  function automatic logic write_error(logic [11:0] addr, longint cycle);
    int link;
    link = (addr - FWD_BASE) / 16;
    if (addr == REG_LANE_ALLOW) begin
      return 0;
    end
    if (addr < FWD_BASE || link >= NUM_LINKS || !(addr[3:0] inside {4'h0, 4'h4})) begin
      return 1;
    end
    return addr[3:0] == 4'h4 && cycle < ack_at_q[link];
  endfunction

  // Next return-lane word of one link: markers every block, messages never across a block start
  function automatic logic [7:0] lane_word(int link);
    longint position;
    longint block;
    logic [7:0] marker[MARKER_BYTES];
    position = word_q[link] % BLOCK_WORDS;
    block = word_q[link] / BLOCK_WORDS;
    word_q[link]++;
    if (position < MARKER_BYTES) begin
      marker[0] = 8'hF6;
      marker[1] = {block < RESTART_BLOCKS, 2'b01, 5'b0};
      marker[2] = 8'h00;
      marker[3] = crc8_byte(crc8_byte(crc8_byte(8'h00, marker[0]), marker[1]), marker[2]);
      if (position == MARKER_BYTES - 1 && lane_set_q && wanted_q[link] != 2'b11) begin
        send(link, '{MSG_LANE, {6'b0, wanted_q[link]}});
      end
      return marker[position];
    end
    if (message_q[link].size() > 0 && message_q[link].size() <= BLOCK_WORDS - position) begin
      return message_q[link].pop_front();
    end
    return 8'hFF;
  endfunction

  always @(posedge clk_i) begin
    longint cycle;
    logic err;
    logic [31:0] value;
    cycle = cycle_i;

    if (scenario.rx_down(cycle)) begin
      clear();
    end else if (psel_i && penable_i && pready_o) begin
      if (pwrite_i) begin
        void'(write_value(paddr_i, pwdata_i, cycle));
      end
    end

    // Answer of an access phase in the next cycle
    if (psel_i && !penable_i) begin
      value = read_value(paddr_i, cycle + 1, err);
      prdata_o <= pwrite_i ? 32'h0 : value;
      pslverr_o <= pwrite_i ? write_error(paddr_i, cycle + 1) : err;
    end
    pready_o <= !scenario.rx_down(cycle + 1);

    for (int link = 0; link < NUM_LINKS; link++) begin
      ret_word_o[link] <= scenario.rx_down(cycle + 1) ? 8'hFF : lane_word(link);
    end
  end

endmodule
