// Register map and records of the control and output unit

package sw_ctrl_pkg;

  localparam int unsigned DataWidth = 32;
  localparam int unsigned AddrWidth = 16;
  localparam int unsigned RegIndexWidth = 5;
  localparam int unsigned CounterWidth = 32;

  localparam logic [DataWidth-1:0] IdValue = 32'h5357_4244;
  localparam logic [15:0] Version = 16'd1;

  // Address map
  localparam logic [3:0] GlobalPage = 4'h0;
  localparam logic [3:0] ChannelPage = 4'h1;
  localparam int unsigned ChannelBlockShift = 7;

  typedef enum logic [1:0] {
    RespOkay   = 2'b00,
    RespSlvErr = 2'b10
  } resp_e;

  // Global registers, index is byte offset / 4
  typedef enum logic [RegIndexWidth-1:0] {
    RegId         = 5'd0,
    RegBuild      = 5'd1,
    RegIrqStatus  = 5'd3,
    RegIrqEnable  = 5'd4,
    RegPpsCount   = 5'd5,
    RegStrayCount = 5'd6
  } global_reg_e;

  // Channel registers, index is offset in the channel block / 4
  typedef enum logic [RegIndexWidth-1:0] {
    ChCfg           = 5'd0,
    ChSymRate       = 5'd1,
    ChThreshold     = 5'd2,
    ChStatus        = 5'd3,
    ChWinOpenLo     = 5'd4,
    ChWinOpenHi     = 5'd5,
    ChWinLen        = 5'd6,
    ChWinCmd        = 5'd7,
    ChSampleCountLo = 5'd8,
    ChSampleCountHi = 5'd9,
    ChPpsLatchLo    = 5'd10,
    ChPpsLatchHi    = 5'd11,
    ChOk            = 5'd12,
    ChRsFail        = 5'd13,
    ChHdrFail       = 5'd14,
    ChTruncated     = 5'd15,
    ChUwMiss        = 5'd16,
    ChPeakFail      = 5'd17,
    ChDropped       = 5'd18,
    ChWinDiscard    = 5'd19,
    ChDetect        = 5'd20
  } channel_reg_e;

  localparam logic [RegIndexWidth-1:0] ChLastReg = ChDetect;

  // Channel counters, first the four report outcomes in status order, then the event kinds
  localparam int unsigned NumStatusCounters = 4;
  localparam int unsigned NumCounters = NumStatusCounters + 5;
  localparam int unsigned FirstCounterReg = 12;

  // Smallest detection threshold the datapath is given
  localparam int unsigned MinThreshold = 2;

  // Field positions
  localparam int unsigned CfgEnableBit = 0;
  localparam int unsigned CfgUwSelectLsb = 4;
  localparam int unsigned CfgAcqRangeLsb = 8;
  localparam int unsigned WinFreeRunBit = 31;
  localparam int unsigned WinCmdArmBit = 0;
  localparam int unsigned WinCmdCancelBit = 1;
  localparam int unsigned StatusDisablePendingBit = 2;
  localparam int unsigned StatusActiveBit = 3;
  localparam int unsigned StatusNextBit = 4;

  // Interrupt sources
  localparam int unsigned NumIrq = 4;
  localparam int unsigned IrqReport = 0;
  localparam int unsigned IrqWindow = 1;
  localparam int unsigned IrqDrop = 2;
  localparam int unsigned IrqPps = 3;

  // Output beat on the report stream
  localparam int unsigned BeatBytes = 8;
  localparam int unsigned ReportBeats = 4;

  typedef struct packed {
    logic [63:0] data;
    logic [BeatBytes-1:0] keep;
    logic last;
    logic user;
  } beat_t;

endpackage
