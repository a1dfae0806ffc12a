// =============================================================================
// opd_regs_pkg.sv : register word indices
// =============================================================================

package opd_regs_pkg;

  // Read-write words, in offset order from TIM0 to MR6 and then the rest
  // verilog_format: off
  localparam int unsigned WordTim0      = 0;
  localparam int unsigned WordTim1      = 1;
  localparam int unsigned WordTim2      = 2;
  localparam int unsigned WordTim3      = 3;
  localparam int unsigned WordTim4      = 4;
  localparam int unsigned WordTim5      = 5;
  localparam int unsigned WordTim6      = 6;
  localparam int unsigned WordTim7      = 7;
  localparam int unsigned WordTim8      = 8;
  localparam int unsigned WordTim9      = 9;
  localparam int unsigned WordLat       = 10;
  localparam int unsigned WordTurn      = 11;
  localparam int unsigned WordPhy       = 12;
  localparam int unsigned WordPhase     = 13;
  localparam int unsigned WordMap       = 14;
  localparam int unsigned WordPage      = 15;
  localparam int unsigned WordSched     = 16;
  localparam int unsigned WordSched2    = 17;
  localparam int unsigned WordQos       = 18;
  localparam int unsigned WordAge0      = 19;
  localparam int unsigned WordAge1      = 20;
  localparam int unsigned WordRegul0    = 21;
  localparam int unsigned WordRef       = 25;
  localparam int unsigned WordZq        = 26;
  localparam int unsigned WordPwr       = 27;
  localparam int unsigned WordPwr2      = 28;
  localparam int unsigned WordCtrlupd   = 29;
  localparam int unsigned WordScrub     = 30;
  localparam int unsigned WordScrubFrom = 31;
  localparam int unsigned WordScrubTo   = 32;
  localparam int unsigned WordFeat      = 33;
  localparam int unsigned WordAlert     = 34;
  localparam int unsigned WordOdt       = 35;
  localparam int unsigned WordMr0       = 36;
  localparam int unsigned WordInitWait  = 43;
  localparam int unsigned WordMrsCmd    = 44;
  localparam int unsigned WordIntEnable = 45;
  localparam int unsigned WordChanFeat  = 46;
  localparam int unsigned WordChanPhy   = 47;
  localparam int unsigned NumWords      = 48;

  localparam int unsigned NumMr         = 7;
  // verilog_format: on

endpackage
