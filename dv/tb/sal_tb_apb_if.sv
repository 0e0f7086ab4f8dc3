// APB ports of every node of the top-level testbench, driven by the software model.
interface sal_tb_apb_if
  import sal_pkg::*;
  import sal_tb_pkg::*;
();

  // The environment's clock process toggles this copy in the same step as its own clock
  logic clk;

  logic                  psel   [NODES_MAX];
  logic                  penable[NODES_MAX];
  logic                  pwrite [NODES_MAX];
  logic [APB_ADDR_W-1:0] paddr  [NODES_MAX];
  logic [APB_DATA_W-1:0] pwdata [NODES_MAX];
  logic [           3:0] pstrb  [NODES_MAX];
  logic [APB_DATA_W-1:0] prdata [NODES_MAX];
  logic                  pready [NODES_MAX];
  logic                  pslverr[NODES_MAX];

endinterface
