// =============================================================================
// tb_regs.svh : register map shared by the top-level testbenches
// =============================================================================

// =============================================================================
// Register addresses
// =============================================================================

localparam bit [11:0] RegId           = 12'h000;
localparam bit [11:0] RegVersion      = 12'h004;
localparam bit [11:0] RegCtrl         = 12'h008;
localparam bit [11:0] RegStatus       = 12'h00C;
localparam bit [11:0] RegIntStatus    = 12'h014;
localparam bit [11:0] RegIntEnable    = 12'h018;
localparam bit [11:0] RegErrLog       = 12'h01C;
localparam bit [11:0] RegReplayTimer  = 12'h020;
localparam bit [11:0] RegNakTimer     = 12'h024;
localparam bit [11:0] RegReplayLimit  = 12'h028;
localparam bit [11:0] RegTrainTimeout = 12'h02C;
localparam bit [11:0] RegShareShift   = 12'h030;
localparam bit [11:0] RegMarkerLimit  = 12'h03C;
localparam bit [11:0] RegCount        = 12'h040;
localparam bit [11:0] RegChanSel      = 12'h080;
localparam bit [11:0] RegChanResv     = 12'h084;
localparam bit [11:0] RegChanCap      = 12'h088;
localparam bit [11:0] RegErrInfo      = 12'h094;
localparam bit [11:0] RegCountHi      = 12'h098;
localparam bit [11:0] RegCount16      = 12'h0A0;
localparam bit [11:0] RegStatSel      = 12'h0C0;
localparam bit [11:0] RegStatLo       = 12'h0C4;
localparam bit [11:0] RegStatHi       = 12'h0C8;
localparam bit [11:0] RegStatClear    = 12'h0CC;
localparam bit [11:0] RegUnmapped     = 12'hFFC;

// =============================================================================
// Constant and reset values
// =============================================================================

localparam bit [31:0] IdValue            = 32'h4D43_3243;
localparam bit [31:0] VersionValue       = 32'h0001_0000;
localparam bit [31:0] CtrlReset          = 32'h1;
localparam bit [31:0] ReplayTimerReset   = 32'd640;
localparam bit [31:0] NakTimerReset      = 32'd512;
localparam bit [31:0] ReplayLimitReset   = 32'd8;
localparam bit [31:0] TrainTimeoutReset  = 32'd65536;

// =============================================================================
// Link counters, index i of COUNT[i]
// =============================================================================

localparam int unsigned EvFlitTx       = 0;
localparam int unsigned EvDataTx       = 1;
localparam int unsigned EvFlitRx       = 2;
localparam int unsigned EvCrcErr       = 3;
localparam int unsigned EvSeqErr       = 4;
localparam int unsigned EvNakTx        = 5;
localparam int unsigned EvNakRx        = 6;
localparam int unsigned EvReplay       = 7;
localparam int unsigned EvReplayLimit  = 8;
localparam int unsigned EvRetrain      = 9;
localparam int unsigned EvRecDrop      = 10;
localparam int unsigned EvMarkerErr    = 11;
localparam int unsigned EvTkeepErr     = 12;
localparam int unsigned EvTrainTimeout = 13;
localparam int unsigned EvLinkUp       = 14;
localparam int unsigned EvLinkDown     = 15;
localparam int unsigned EvDataRx       = 16;
localparam int unsigned EvDegrade      = 17;
localparam int unsigned LinkCounters   = 18;

// Counters of the logged errors, in KIND order
localparam int unsigned LoggedCounters[6] = '{
    EvCrcErr, EvSeqErr, EvRecDrop, EvMarkerErr, EvTkeepErr, EvTrainTimeout
};

function automatic bit [11:0] count_addr(int unsigned index);
  return index < 16 ? RegCount + 12'(4 * index) : RegCount16 + 12'(4 * (index - 16));
endfunction

// 48-bit traffic counters; the others are 32 bits wide
function automatic bit count_is_traffic(int unsigned index);
  return index inside {EvFlitTx, EvDataTx, EvFlitRx, EvDataRx};
endfunction

// =============================================================================
// Interrupt sources, bit k of INT_STATUS; 0 to 5 are also the ERR_LOG KIND
// =============================================================================

localparam int unsigned IntCrcErr       = 0;
localparam int unsigned IntSeqErr       = 1;
localparam int unsigned IntRecDrop      = 2;
localparam int unsigned IntMarkerErr    = 3;
localparam int unsigned IntTkeepErr     = 4;
localparam int unsigned IntTrainTimeout = 5;
localparam int unsigned IntLinkUp       = 6;
localparam int unsigned IntLinkDown     = 7;
localparam int unsigned IntRetrain      = 8;
localparam int unsigned IntDegrade      = 9;
localparam int unsigned IntReplayLimit  = 10;
localparam bit [31:0]   IntAll          = 32'h0000_07FF;

// =============================================================================
// STATUS encodings and channel statistics
// =============================================================================

localparam int unsigned StateExchange = 3;
localparam int unsigned StateActive   = 4;
localparam int unsigned WidthX2       = 1;
localparam int unsigned WidthX4       = 2;
localparam int unsigned WidthX8       = 3;

localparam int unsigned StatCounterN  = 5;
localparam bit [31:0]   StatClearAll  = 32'h100;

function automatic bit [31:0] stat_sel_value(int unsigned chan, int unsigned counter,
                                             bit clear_on_read);
  return {15'd0, clear_on_read, 5'd0, 3'(counter), 8'(chan)};
endfunction
