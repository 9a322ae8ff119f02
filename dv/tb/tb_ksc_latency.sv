// Crossbar exit monitor for the latency measurement: with +xbar_dump, every cell that leaves the
// crossbar into a release store is written to dump_xbar.txt
module tb_ksc_latency
  import ksc_pkg::*;
  import tb_ksc_pkg::*;
#(
  parameter int unsigned NUM_PORTS = 8
) (
  input logic                      clk_i,
  input longint                    cycle_i,
  input logic      [NUM_PORTS-1:0] cell_valid_i,
  input ksc_cell_t [NUM_PORTS-1:0] cell_i
);

  tb_ksc_case scenario;
  bit         dumping;
  int         xbar_fd;

  initial begin
    scenario = get_case();
    dumping = $test$plusargs("xbar_dump");
    if (dumping) begin
      xbar_fd = $fopen(scenario.path("dump_xbar.txt"), "w");
      if (xbar_fd == 0) begin
        $fatal(1, "tb: can't write dump_xbar.txt");
      end
    end
  end

  // One line per cell: cycle port kind last link patch slot round_slot
  always @(posedge clk_i) begin
    if (dumping) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (cell_valid_i[port] === 1'b1) begin
          if ($isunknown(cell_i[port].tag)) begin
            fail($sformatf("cycle %0d: crossbar cell to port %0d has an unknown tag", cycle_i, port));
          end
          $fwrite(xbar_fd, "%0d %0d %0d %0d %0d %0d %0d %0d\n", cycle_i, port, cell_i[port].tag.kind,
                  cell_i[port].tag.last, cell_i[port].tag.link, cell_i[port].tag.patch,
                  cell_i[port].tag.slot, cell_i[port].tag.round_slot);
        end
      end
    end
  end

  final begin
    if (dumping) begin
      $fclose(xbar_fd);
    end
  end

endmodule
