// Register map

package rbl_regs_pkg;

  localparam int unsigned AddrWidth = 12;
  localparam int unsigned RingSelectWidth = 2;

  typedef logic [AddrWidth-1:0] addr_t;

  // Register offsets
  localparam addr_t AddrId = 12'h000;
  localparam addr_t AddrCtrl = 12'h004;
  localparam addr_t AddrStatus = 12'h008;
  localparam addr_t AddrTimeLo = 12'h010;
  localparam addr_t AddrTimeHi = 12'h014;
  localparam addr_t AddrIrqStatus = 12'h020;
  localparam addr_t AddrIrqEnable = 12'h024;
  localparam addr_t AddrBeatCount = 12'h030;
  localparam addr_t AddrSlotOverflow = 12'h034;
  localparam addr_t AddrSearchBack = 12'h038;
  localparam addr_t AddrSearchBackDrop = 12'h03C;
  localparam addr_t AddrCondSelect = 12'h040;
  localparam addr_t AddrCondCommit = 12'h044;
  localparam addr_t AddrCondCoefIndex = 12'h048;
  localparam addr_t AddrCondCoefData = 12'h04C;
  localparam addr_t AddrBeatShift = 12'h050;
  localparam addr_t AddrLeadOffDebounce = 12'h060;
  localparam addr_t AddrRunLimit = 12'h064;
  localparam addr_t AddrFlatThreshold = 12'h068;
  localparam addr_t AddrNoiseThreshold = 12'h06C;
  localparam addr_t AddrQuality = 12'h070;
  localparam addr_t AddrLeadRestores = 12'h074;
  localparam addr_t AddrRsyncDelay = 12'h080;
  localparam addr_t AddrRsyncWidth = 12'h084;
  localparam addr_t AddrRefractory = 12'h088;
  localparam addr_t AddrPause = 12'h08C;
  localparam addr_t AddrLeadEnable = 12'h090;
  localparam addr_t AddrRsyncPolarity = 12'h094;
  localparam addr_t AddrLearnTicks = 12'h098;
  localparam addr_t AddrRsyncLate = 12'h09C;
  localparam addr_t AddrPreFiducial = 12'h0A0;
  localparam addr_t AddrJoinQuiet = 12'h0A4;
  localparam addr_t AddrLeadJoined = 12'h0A8;
  localparam addr_t AddrModelAddr = 12'h0C0;
  localparam addr_t AddrModelLoad = 12'h0C4;
  localparam addr_t AddrModelStatus = 12'h0C8;
  localparam addr_t AddrModelPending = 12'h0CC;
  localparam addr_t AddrWriteBursts = 12'h160;
  localparam addr_t AddrPacerCtrl = 12'h180;
  localparam addr_t AddrPacerSlope = 12'h184;
  localparam addr_t AddrPacerWidth = 12'h188;
  localparam addr_t AddrPacerBlank = 12'h18C;
  localparam addr_t AddrPacerCount = 12'h190;
  localparam addr_t AddrEventEnable = 12'h1A0;
  localparam addr_t AddrHeartRateInterval = 12'h1A4;
  localparam addr_t AddrRunLength = 12'h1A8;
  localparam addr_t AddrBigeminyLength = 12'h1AC;
  localparam addr_t AddrHeartRate = 12'h1B0;
  localparam addr_t AddrEventDrops = 12'h1B4;
  localparam addr_t AddrSnippetPolicy = 12'h1C0;
  localparam addr_t AddrSnippetRequest = 12'h1C4;
  localparam addr_t AddrSnippetTruncated = 12'h1C8;

  // Ring register block, 0x100 + 0x20 per ring
  localparam logic [3:0] RingPage = 4'h1;

  typedef enum logic [2:0] {
    RingCtrl   = 3'd0,
    RingBase   = 3'd1,
    RingSize   = 3'd2,
    RingHead   = 3'd3,
    RingTail   = 3'd4,
    RingDrops  = 3'd5,
    RingFailed = 3'd6,
    RingError  = 3'd7
  } ring_reg_e;

endpackage
