// Back-to-back testbench: case data, error count and link helpers
package tb_ksc_pkg;

  localparam int unsigned TB_MAX_LINKS = 8;
  localparam int unsigned TB_MAX_PORTS = 8;
  localparam int unsigned TB_ERRORS_SHOWN = 60;
  localparam logic [31:0] TB_ID_VALUE = 32'h4B53_4331;

  // Channel event kinds of the channel file
  localparam int unsigned EV_FLIP = 0;
  localparam int unsigned EV_LOSS_BEGIN = 1;
  localparam int unsigned EV_LOSS_END = 2;
  localparam int unsigned EV_TX_RESET = 3;
  localparam int unsigned EV_TX_RELEASE = 4;
  localparam int unsigned EV_RX_RESET = 5;
  localparam int unsigned EV_RX_RELEASE = 6;
  localparam int unsigned EV_STALL = 7;
  localparam int unsigned EV_STALL_END = 8;

  // Cycles of the reset synchronizer after a release
  localparam longint RESET_SYNC_CYCLES = 2;

  typedef struct {
    longint cycle;
    int     kind;
    int     link;
    int     dir;
    int     lane;
    int     arg;
  } tb_event_t;

  typedef struct {
    int     index;
    longint start;
    longint stop;
  } tb_window_t;

  int unsigned errors = 0;

  function automatic void fail(string text);
    errors++;
    if (errors <= TB_ERRORS_SHOWN) begin
      $display("ERROR tb: %s", text);
    end else if (errors == TB_ERRORS_SHOWN + 1) begin
      $display("ERROR tb: further errors are counted but not shown");
    end
  endfunction

  // Wrapping comparison of 16-bit round numbers
  function automatic bit round_after(logic [15:0] a, logic [15:0] b);
    logic [15:0] difference;
    difference = a - b;
    return difference < 16'h8000;
  endfunction

  // CRC-8 x^8 + x^2 + x + 1, most significant bit first
  function automatic logic [7:0] crc8_byte(logic [7:0] crc, logic [7:0] data);
    logic [7:0] value;
    value = crc ^ data;
    for (int i = 0; i < 8; i++) begin
      value = value[7] ? ((value << 1) ^ 8'h07) : (value << 1);
    end
    return value;
  endfunction

  // Fields of a line split at blanks
  function automatic void split(string line, ref string fields[$]);
    string word;
    fields.delete();
    word = "";
    for (int i = 0; i < line.len(); i++) begin
      if (line[i] == " " || line[i] == "\t") begin
        if (word.len() > 0) begin
          fields.push_back(word);
        end
        word = "";
      end else begin
        word = {word, string'(line[i])};
      end
    end
    if (word.len() > 0) begin
      fields.push_back(word);
    end
  endfunction

  function automatic bit parse_decimal(string text, output longint value);
    value = 0;
    if (text.len() == 0 || text.len() > 18) begin
      return 0;
    end
    for (int i = 0; i < text.len(); i++) begin
      if (text[i] < "0" || text[i] > "9") begin
        return 0;
      end
      value = value * 10 + (text[i] - "0");
    end
    return 1;
  endfunction

  function automatic bit parse_hex(string text, output logic [63:0] value);
    byte digit;
    value = '0;
    if (text.len() == 0 || text.len() > 16) begin
      return 0;
    end
    for (int i = 0; i < text.len(); i++) begin
      digit = text[i];
      if (digit >= "0" && digit <= "9") begin
        value = (value << 4) | 64'(digit - "0");
      end else if (digit >= "a" && digit <= "f") begin
        value = (value << 4) | 64'(digit - "a" + 10);
      end else if (digit >= "A" && digit <= "F") begin
        value = (value << 4) | 64'(digit - "A" + 10);
      end else begin
        return 0;
      end
    end
    return 1;
  endfunction

  `include "tb_ksc_case.svh"

  tb_ksc_case the_case;

  // Every unit reads the case through here; the first caller loads it
  function automatic tb_ksc_case get_case();
    if (the_case == null) begin
      the_case = new();
      the_case.load();
    end
    return the_case;
  endfunction

endpackage
