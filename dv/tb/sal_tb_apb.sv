// APB master of the software model, shared by every node of the top-level testbench.
package sal_tb_apb_pkg;
  import sal_pkg::*;
  import sal_tb_pkg::*;

  localparam int unsigned APB_WAIT_MAX = 4096;

  // The access is a class method so that Verilator compiles it once. Verilator copies a
  // module's task into every call, and as a task of the environment the access made up
  // most of the code generated for the tests.
  class sal_tb_apb;
    virtual sal_tb_apb_if bus;

    function new(virtual sal_tb_apb_if ports);
      bus = ports;
    endfunction

    task automatic access(input int node, input bit write, input logic [15:0] addr, input logic [31:0] data,
                          input logic [3:0] strobe, output logic [31:0] read_data, output bit error,
                          output int unsigned waits);
      int unsigned waited;
      bus.psel[node] <= 1'b1;
      bus.penable[node] <= 1'b0;
      bus.pwrite[node] <= write;
      bus.paddr[node] <= addr;
      bus.pwdata[node] <= data;
      bus.pstrb[node] <= write ? strobe : 4'h0;
      @(posedge bus.clk);
      bus.penable[node] <= 1'b1;
      waited = 0;
      do begin
        @(posedge bus.clk);
        waited++;
        if (waited > APB_WAIT_MAX) begin
          fail($sformatf("node %0d APB access to 0x%03x never completes", node, addr));
          $fatal(1, "TEST FAILED");
        end
      end while (!bus.pready[node]);
      read_data = bus.prdata[node];
      error = bus.pslverr[node];
      waits = waited - 1;
      bus.psel[node] <= 1'b0;
      bus.penable[node] <= 1'b0;
    endtask
  endclass

endpackage
