// Pins of sw_bdm_top as seen by the testbench

interface tb_dut_if (
    input logic clk
);

  logic        rst_n;

  logic        s_tvalid;
  logic        s_tready;
  logic [31:0] s_tdata;
  logic [ 4:0] s_tuser;

  logic        m_tvalid;
  logic        m_tready;
  logic [63:0] m_tdata;
  logic [ 7:0] m_tkeep;
  logic        m_tlast;
  logic        m_tuser;

  logic        awvalid;
  logic        awready;
  logic [15:0] awaddr;
  logic [ 2:0] awprot;
  logic        wvalid;
  logic        wready;
  logic [31:0] wdata;
  logic [ 3:0] wstrb;
  logic        bvalid;
  logic        bready;
  logic [ 1:0] bresp;
  logic        arvalid;
  logic        arready;
  logic [15:0] araddr;
  logic [ 2:0] arprot;
  logic        rvalid;
  logic        rready;
  logic [31:0] rdata;
  logic [ 1:0] rresp;

  logic        pps;
  logic        irq;

endinterface
