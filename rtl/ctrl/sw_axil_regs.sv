// AXI4-Lite slave of the register map. Writes and reads are decoded into a small register bus
// that every register block of the unit listens to. A read samples the registers in the cycle
// after its address is accepted, and a write commits no earlier than that, so a read and a write
// accepted together on one address return the old value. Most blocks answer one cycle after the
// sample and the counters one cycle later. The global identification and interrupt registers live
// here as well.

module sw_axil_regs #(
    parameter int unsigned NumChannels = 32,
    parameter int unsigned MaxDepth = 8,
    localparam int unsigned ChannelIndexWidth = (NumChannels > 1) ? $clog2(NumChannels) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    // AXI4-Lite slave
    input  logic                              s_axil_awvalid_i,
    output logic                              s_axil_awready_o,
    input  logic [sw_ctrl_pkg::AddrWidth-1:0] s_axil_awaddr_i,
    input  logic                              s_axil_wvalid_i,
    output logic                              s_axil_wready_o,
    input  logic [sw_ctrl_pkg::DataWidth-1:0] s_axil_wdata_i,
    output logic                              s_axil_bvalid_o,
    input  logic                              s_axil_bready_i,
    output logic [                       1:0] s_axil_bresp_o,
    input  logic                              s_axil_arvalid_i,
    output logic                              s_axil_arready_o,
    input  logic [sw_ctrl_pkg::AddrWidth-1:0] s_axil_araddr_i,
    output logic                              s_axil_rvalid_o,
    input  logic                              s_axil_rready_i,
    output logic [sw_ctrl_pkg::DataWidth-1:0] s_axil_rdata_o,
    output logic [                       1:0] s_axil_rresp_o,

    // Register bus, writes
    output logic                                  write_o,
    output logic                                  write_global_o,
    output logic [         ChannelIndexWidth-1:0] write_channel_o,
    output logic [sw_ctrl_pkg::RegIndexWidth-1:0] write_index_o,
    output logic [    sw_ctrl_pkg::DataWidth-1:0] write_data_o,
    input  logic                                  command_done_i,
    input  logic                                  command_error_i,

    // Register bus, reads
    output logic                                  read_o,
    output logic                                  read_global_o,
    output logic [         ChannelIndexWidth-1:0] read_channel_o,
    output logic [sw_ctrl_pkg::RegIndexWidth-1:0] read_index_o,
    input  logic [    sw_ctrl_pkg::DataWidth-1:0] read_data_i,
    input  logic [    sw_ctrl_pkg::DataWidth-1:0] read_late_data_i,

    // Interrupt
    input  logic [sw_ctrl_pkg::NumIrq-1:0] irq_set_i,
    output logic                           irq_o
);

  import sw_ctrl_pkg::*;

  localparam logic [DataWidth-1:0] BuildValue = {Version, 4'd0, 4'(MaxDepth), 8'(NumChannels)};

  typedef struct packed {
    logic mapped;
    logic global_page;
    logic [ChannelIndexWidth-1:0] channel;
    logic [RegIndexWidth-1:0] index;
  } access_t;

  function automatic access_t decode(input logic [AddrWidth-1:0] address);
    access_t access;
    logic [4:0] channel_field;
    logic [RegIndexWidth-1:0] index;

    channel_field      = address[11:ChannelBlockShift];
    index              = address[ChannelBlockShift-1:2];
    access.global_page = (address[15:12] == GlobalPage);
    access.channel     = channel_field[ChannelIndexWidth-1:0];
    access.index       = index;
    access.mapped      = 1'b0;
    if (address[1:0] == 2'b00) begin
      if (address[15:12] == GlobalPage) begin
        access.mapped = (channel_field == '0) &&
            (index inside {RegId, RegBuild, RegIrqStatus, RegIrqEnable, RegPpsCount, RegStrayCount});
      end else if (address[15:12] == ChannelPage) begin
        access.mapped = ({1'b0, channel_field} < 6'(NumChannels)) && (index <= ChLastReg);
      end
    end
    return access;
  endfunction

  // Write address and data holding registers
  logic aw_full;
  access_t aw_access;
  logic w_full;
  logic [DataWidth-1:0] w_data;
  logic command_wait;
  logic b_valid;
  resp_e b_resp;
  logic commit;
  logic is_command;

  assign s_axil_awready_o = rst_ni && !aw_full;
  assign s_axil_wready_o = rst_ni && !w_full;
  assign s_axil_bvalid_o = rst_ni && b_valid;
  assign s_axil_bresp_o = b_resp;

  assign commit = aw_full && w_full && !b_valid && !command_wait;
  assign is_command = !aw_access.global_page && (aw_access.index == ChWinCmd);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      aw_full      <= 1'b0;
      aw_access    <= '0;
      w_full       <= 1'b0;
      w_data       <= '0;
      command_wait <= 1'b0;
      b_valid      <= 1'b0;
      b_resp       <= RespOkay;
    end else begin
      if (s_axil_awvalid_i && s_axil_awready_o) begin
        aw_full   <= 1'b1;
        aw_access <= decode(s_axil_awaddr_i);
      end else if (commit) begin
        aw_full <= 1'b0;
      end

      if (s_axil_wvalid_i && s_axil_wready_o) begin
        w_full <= 1'b1;
        w_data <= s_axil_wdata_i;
      end else if (commit) begin
        w_full <= 1'b0;
      end

      // Window commands answer once the window sets have been updated
      if (commit && aw_access.mapped && is_command) begin
        command_wait <= 1'b1;
      end else if (command_wait && command_done_i) begin
        command_wait <= 1'b0;
      end

      if (commit && !(aw_access.mapped && is_command)) begin
        b_valid <= 1'b1;
        b_resp  <= aw_access.mapped ? RespOkay : RespSlvErr;
      end else if (command_wait && command_done_i) begin
        b_valid <= 1'b1;
        b_resp  <= command_error_i ? RespSlvErr : RespOkay;
      end else if (s_axil_bready_i) begin
        b_valid <= 1'b0;
      end
    end
  end

  assign write_o         = commit && aw_access.mapped;
  assign write_global_o  = aw_access.global_page;
  assign write_channel_o = aw_access.channel;
  assign write_index_o   = aw_access.index;
  assign write_data_o    = w_data;

  // Read pipeline: address, register sample, block words, counter word, response
  logic ar_full;
  access_t ar_access;
  logic read_wait;
  logic read_late;
  logic read_mapped;
  logic [DataWidth-1:0] early_data;
  logic r_valid;
  resp_e r_resp;
  logic [DataWidth-1:0] r_data;
  logic [DataWidth-1:0] own_read_data;

  assign s_axil_arready_o = rst_ni && !ar_full && !read_wait && !read_late && !r_valid;
  assign s_axil_rvalid_o  = rst_ni && r_valid;
  assign s_axil_rresp_o   = r_resp;
  assign s_axil_rdata_o   = r_data;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ar_full     <= 1'b0;
      ar_access   <= '0;
      read_wait   <= 1'b0;
      read_late   <= 1'b0;
      read_mapped <= 1'b0;
      r_valid     <= 1'b0;
      r_resp      <= RespOkay;
      r_data      <= '0;
    end else begin
      if (s_axil_arvalid_i && s_axil_arready_o) begin
        ar_full   <= 1'b1;
        ar_access <= decode(s_axil_araddr_i);
      end else begin
        ar_full <= 1'b0;
      end

      read_wait <= ar_full;
      read_late <= read_wait;
      if (ar_full) begin
        read_mapped <= ar_access.mapped;
      end

      if (read_late) begin
        r_valid <= 1'b1;
        r_resp  <= read_mapped ? RespOkay : RespSlvErr;
        r_data  <= read_mapped ? (early_data | read_late_data_i) : '0;
      end else if (s_axil_rready_i) begin
        r_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_wait) begin
      early_data <= own_read_data | read_data_i;
    end
  end

  assign read_o         = ar_full && ar_access.mapped;
  assign read_global_o  = ar_access.global_page;
  assign read_channel_o = ar_access.channel;
  assign read_index_o   = ar_access.index;

  // Interrupt status and enable
  logic [NumIrq-1:0] irq_status;
  logic [NumIrq-1:0] irq_enable;
  logic [NumIrq-1:0] irq_clear;
  logic irq_q;

  assign irq_clear = (write_o && write_global_o && (write_index_o == RegIrqStatus)) ?
      w_data[NumIrq-1:0] : '0;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      irq_status <= '0;
      irq_enable <= '0;
      irq_q      <= 1'b0;
    end else begin
      irq_status <= (irq_status & ~irq_clear) | irq_set_i;
      if (write_o && write_global_o && (write_index_o == RegIrqEnable)) begin
        irq_enable <= w_data[NumIrq-1:0];
      end
      irq_q <= |(irq_status & irq_enable);
    end
  end

  assign irq_o = rst_ni && irq_q;

  // Global registers kept here
  always_ff @(posedge clk_i) begin
    own_read_data <= '0;
    if (read_o && read_global_o) begin
      case (read_index_o)
        RegId:        own_read_data <= IdValue;
        RegBuild:     own_read_data <= BuildValue;
        RegIrqStatus: own_read_data <= DataWidth'(irq_status);
        RegIrqEnable: own_read_data <= DataWidth'(irq_enable);
        default:      own_read_data <= '0;
      endcase
    end
  end

endmodule
