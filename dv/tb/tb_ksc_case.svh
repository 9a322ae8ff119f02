// Scenario of one run: build parameters, strobe schedule, channel events and their windows
class tb_ksc_case;

  string dir;

  longint num_links;
  longint num_ports;
  longint links;
  longint ports;
  longint reset_cycles;
  longint first_strobe;
  longint strobe_period;
  longint strobes;
  longint end_cycle;
  longint poll_timeout;
  longint random_init;
  longint fwd_delay[TB_MAX_LINKS];
  longint fwd_skew[TB_MAX_LINKS];
  longint ret_delay[TB_MAX_LINKS];

  tb_event_t  events[$];
  tb_window_t tx_resets[$];
  tb_window_t rx_resets[$];
  tb_window_t stalls[$];

  function new();
    for (int link = 0; link < TB_MAX_LINKS; link++) begin
      fwd_delay[link] = 40;
      fwd_skew[link] = 0;
      ret_delay[link] = 40;
    end
  endfunction

  function string path(string name);
    return {dir, "/", name};
  endfunction

  // One text line without its line end; returns 0 at the end of the file
  static function bit read_line(int fd, output string line);
    int count;
    line = "";
    count = $fgets(line, fd);
    if (count == 0) begin
      return 0;
    end
    while (line.len() > 0 && (line[line.len()-1] == "\n" || line[line.len()-1] == "\r")) begin
      line = line.substr(0, line.len() - 2);
    end
    return 1;
  endfunction

  function void load();
    if (!$value$plusargs("case=%s", dir)) begin
      $fatal(1, "tb: +case=FOLDER is required (the folder of the generated stimulus)");
    end
    load_config();
    load_channel();
  endfunction

  function void load_config();
    int fd;
    int number;
    string line;
    string name;
    string fields[$];
    longint index;
    longint value;
    bit seen[string];
    string required[$];

    fd = $fopen(path("config.txt"), "r");
    if (fd == 0) begin
      $fatal(1, "tb: can't open %s", path("config.txt"));
    end
    number = 0;
    while (read_line(fd, line)) begin
      number++;
      split(line, fields);
      if (fields.size() != 3 || !parse_decimal(fields[1], index) || !parse_decimal(fields[2], value)) begin
        $fatal(1, "tb: config.txt:%0d can't be parsed: '%s'", number, line);
      end
      name = fields[0];
      if (index < 0 || index >= TB_MAX_LINKS) begin
        $fatal(1, "tb: config.txt:%0d index %0d out of range", number, index);
      end
      seen[name] = 1;
      case (name)
        "num_links": num_links = value;
        "num_ports": num_ports = value;
        "links": links = value;
        "ports": ports = value;
        "reset_cycles": reset_cycles = value;
        "first_strobe": first_strobe = value;
        "strobe_period": strobe_period = value;
        "strobes": strobes = value;
        "end_cycle": end_cycle = value;
        "poll_timeout": poll_timeout = value;
        "random_init": random_init = value;
        "fwd_delay": fwd_delay[index] = value;
        "fwd_skew": fwd_skew[index] = value;
        "ret_delay": ret_delay[index] = value;
        default: $fatal(1, "tb: config.txt:%0d unknown key '%s'", number, name);
      endcase
    end
    $fclose(fd);

    required = '{"num_links", "num_ports", "links", "ports", "reset_cycles", "first_strobe",
                 "strobe_period", "strobes", "end_cycle", "poll_timeout", "random_init"};
    foreach (required[i]) begin
      if (!seen.exists(required[i])) begin
        $fatal(1, "tb: config.txt has no '%s'", required[i]);
      end
    end
    if (links < 1 || links > TB_MAX_LINKS || ports < 1 || ports > TB_MAX_PORTS) begin
      $fatal(1, "tb: config.txt: %0d links and %0d ports are out of range", links, ports);
    end
    if (strobe_period < 1 || reset_cycles < 1) begin
      $fatal(1, "tb: config.txt: strobe period and reset cycles must be positive");
    end
    for (int link = 0; link < TB_MAX_LINKS; link++) begin
      if (fwd_delay[link] < 1 || ret_delay[link] < 1 || fwd_skew[link] < 0 || fwd_skew[link] > 16) begin
        $fatal(1, "tb: config.txt: channel delays of link %0d out of range", link);
      end
    end
  endfunction

  function void load_channel();
    int fd;
    int number;
    string line;
    string fields[$];
    longint values[5];
    logic [63:0] argument;
    tb_event_t entry;
    longint previous;
    longint open_start[string];

    fd = $fopen(path("channel.txt"), "r");
    if (fd == 0) begin
      $fatal(1, "tb: can't open %s", path("channel.txt"));
    end
    number = 0;
    previous = 0;
    while (read_line(fd, line)) begin
      number++;
      split(line, fields);
      if (fields.size() != 6 || !parse_decimal(fields[0], values[0]) || !parse_decimal(fields[1], values[1])
          || !parse_decimal(fields[2], values[2]) || !parse_decimal(fields[3], values[3])
          || !parse_decimal(fields[4], values[4]) || !parse_hex(fields[5], argument)
          || argument > 64'hFF) begin
        $fatal(1, "tb: channel.txt:%0d can't be parsed: '%s'", number, line);
      end
      entry.cycle = values[0];
      entry.kind = int'(values[1]);
      entry.link = int'(values[2]);
      entry.dir = int'(values[3]);
      entry.lane = int'(values[4]);
      entry.arg = int'(argument);
      if (entry.cycle < previous) begin
        $fatal(1, "tb: channel.txt:%0d is not sorted by cycle", number);
      end
      previous = entry.cycle;
      if (entry.kind < EV_FLIP || entry.kind > EV_STALL_END || entry.dir < 0 || entry.dir > 1
          || entry.lane < 0 || entry.lane > 1 || (entry.dir == 1 && entry.lane != 0)) begin
        $fatal(1, "tb: channel.txt:%0d has an unknown event: '%s'", number, line);
      end
      if (entry.kind inside {EV_STALL, EV_STALL_END}) begin
        if (entry.link < 0 || entry.link >= ports) begin
          $fatal(1, "tb: channel.txt:%0d port %0d is not in use", number, entry.link);
        end
      end else if (entry.link < 0 || entry.link >= links) begin
        $fatal(1, "tb: channel.txt:%0d link %0d is not in use", number, entry.link);
      end
      events.push_back(entry);
      pair_window(entry, number, open_start);
    end
    $fclose(fd);
    if (open_start.num() != 0) begin
      $fatal(1, "tb: channel.txt has events that never end");
    end
  endfunction

  // Loss, reset and stall events come in begin and end pairs
  function void pair_window(tb_event_t entry, int number, ref longint open_start[string]);
    string key;
    tb_window_t window;
    int first_kind;

    if (entry.kind == EV_FLIP) begin
      return;
    end
    first_kind = (entry.kind % 2 == 1) ? entry.kind : entry.kind - 1;
    key = $sformatf("%0d.%0d.%0d.%0d", first_kind, entry.link, entry.dir, entry.lane);
    if (entry.kind % 2 == 1) begin
      if (open_start.exists(key)) begin
        $fatal(1, "tb: channel.txt:%0d starts an event that is already open", number);
      end
      open_start[key] = entry.cycle;
      return;
    end
    if (!open_start.exists(key)) begin
      $fatal(1, "tb: channel.txt:%0d ends an event that never started", number);
    end
    window.index = entry.link;
    window.start = open_start[key];
    window.stop = entry.cycle;
    open_start.delete(key);
    case (entry.kind)
      EV_TX_RELEASE: tx_resets.push_back(window);
      EV_RX_RELEASE: rx_resets.push_back(window);
      EV_STALL_END: stalls.push_back(window);
      default: ;
    endcase
  endfunction

  // From a random initial state a flop whose reset starts low sees no falling edge, so it holds
  // its drawn value until the first clock edge; cycle 0 then shows nothing of the design. A
  // two-state simulator starts every run that way.
  function bit settled(longint cycle);
`ifdef VERILATOR
    return cycle > 0;
`else
    return cycle > 0 || random_init == 0;
`endif
  endfunction

  // Strobe schedule
  function bit is_strobe(longint cycle);
    if (cycle < first_strobe) begin
      return 0;
    end
    return ((cycle - first_strobe) % strobe_period == 0)
        && ((cycle - first_strobe) / strobe_period < strobes);
  endfunction

  // Strobes pulsed up to and including a cycle
  function longint strobes_by(longint cycle);
    longint count;
    if (cycle < first_strobe) begin
      return 0;
    end
    count = (cycle - first_strobe) / strobe_period + 1;
    return (count > strobes) ? strobes : count;
  endfunction

  function longint strobe_cycle(longint index);
    return first_strobe + index * strobe_period;
  endfunction

  // Reset inputs low in a cycle
  function bit tx_asserted(int link, longint cycle);
    if (cycle < reset_cycles) begin
      return 1;
    end
    foreach (tx_resets[i]) begin
      if (tx_resets[i].index == link && cycle >= tx_resets[i].start && cycle < tx_resets[i].stop) begin
        return 1;
      end
    end
    return 0;
  endfunction

  function bit rx_asserted(longint cycle);
    if (cycle < reset_cycles) begin
      return 1;
    end
    foreach (rx_resets[i]) begin
      if (cycle >= rx_resets[i].start && cycle < rx_resets[i].stop) begin
        return 1;
      end
    end
    return 0;
  endfunction

  // In reset or in the synchronizer cycles after a release
  function bit tx_down(int link, longint cycle);
    if (cycle < reset_cycles + RESET_SYNC_CYCLES) begin
      return 1;
    end
    foreach (tx_resets[i]) begin
      if (tx_resets[i].index == link && cycle >= tx_resets[i].start
          && cycle < tx_resets[i].stop + RESET_SYNC_CYCLES) begin
        return 1;
      end
    end
    return 0;
  endfunction

  function bit rx_down(longint cycle);
    if (cycle < reset_cycles + RESET_SYNC_CYCLES) begin
      return 1;
    end
    foreach (rx_resets[i]) begin
      if (cycle >= rx_resets[i].start && cycle < rx_resets[i].stop + RESET_SYNC_CYCLES) begin
        return 1;
      end
    end
    return 0;
  endfunction

  // First cycle after the synchronized release
  function bit tx_first(int link, longint cycle);
    return tx_down(link, cycle - 1) && !tx_down(link, cycle);
  endfunction

  function bit rx_first(longint cycle);
    return rx_down(cycle - 1) && !rx_down(cycle);
  endfunction

  function bit stalled(int port, longint cycle);
    foreach (stalls[i]) begin
      if (stalls[i].index == port && cycle >= stalls[i].start && cycle < stalls[i].stop) begin
        return 1;
      end
    end
    return 0;
  endfunction

  function bit stalled_between(int port, longint first, longint last);
    foreach (stalls[i]) begin
      if (stalls[i].index == port && stalls[i].start <= last && first < stalls[i].stop) begin
        return 1;
      end
    end
    return 0;
  endfunction

endclass
