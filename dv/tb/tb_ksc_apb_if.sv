// APB4 requester of the unit testbenches, with each phase driven on a falling clock edge
`timescale 1ns / 1ps

interface tb_ksc_apb_if (
    input logic clk_i
);

  import tb_ksc_common_pkg::*;

  tb_apb_request_t  request;
  tb_apb_response_t response;

  initial begin
    request = apb_idle();
  end

  // Setup phase from the next falling edge
  task automatic setup(input bit write, input logic [11:0] addr, input logic [31:0] data,
                       input logic [3:0] strb);
    @(negedge clk_i);
    request = apb_setup(write, addr, data, strb);
  endtask

  // Access phase from the next falling edge. PREADY is sampled just after
  // each falling edge, for at most limit wait states.
  task automatic access (input int unsigned limit, output tb_apb_response_t answer,
                         output int unsigned waits);
    @(negedge clk_i);
    request = apb_access(request);
    #0.1;
    waits = 0;
    while (response.ready !== 1'b1 && waits < limit) begin
      waits++;
      @(negedge clk_i);
      #0.1;
    end
    answer = response;
  endtask

  // Bus idle from the next falling edge
  task automatic finish();
    @(negedge clk_i);
    request = apb_idle();
  endtask

endinterface
