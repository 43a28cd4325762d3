// Top-level testbench classes

package ud_tb_pkg;
  import ud_ref_pkg::*;

  // Port widths
  localparam int unsigned FeedW = ud_pkg::FeedW;
  localparam int unsigned FeedKeepW = ud_pkg::FeedKeepW;
  localparam int unsigned FeedBytes = FeedW / 8;
  localparam int unsigned DecW = ud_pkg::DecW;
  localparam int unsigned DecUserW = ud_pkg::DecUserW;
  localparam int unsigned DecDestW = ud_pkg::DecDestW;
  localparam int unsigned ApbAddrW = ud_pkg::ApbAddrW;
  localparam int unsigned AxiAddrW = ud_pkg::AxiAddrW;
  localparam int unsigned AxiIdW = ud_pkg::AxiIdW;

  // Feed framing
  localparam int MaxPayload = 1472;
  localparam int FrameOverhead = 66;

  localparam int unsigned ClockPeriodPs = 2560;
  localparam int LatencyTarget = 24;

  typedef byte unsigned bytes_t[$];

  `include "ud_tb_regs.svh"

  `include "ud_tb_log.svh"
  `include "ud_tb_feed.svh"
  `include "ud_tb_sink.svh"
  `include "ud_tb_host.svh"
  `include "ud_tb_scoreboard.svh"
  `include "ud_tb_env.svh"
  `include "ud_tb_tests.svh"

endpackage
