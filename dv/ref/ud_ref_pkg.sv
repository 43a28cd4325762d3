// Uppsala-DTE reference model

package ud_ref_pkg;

  // Class members read only by the testbench or through ref arguments show in Verilator as
  // unused or undriven, so those checks are off inside this package.
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off UNDRIVEN */
  // Classes live in include files named by topic
  /* verilator lint_off DECLFILENAME */
  // The register map is complete for the testbench, which uses more of it than the model
  /* verilator lint_off UNUSEDPARAM */

  // Global registers
  localparam int unsigned RefRegId = 32'h0000;
  localparam int unsigned RefRegVersion = 32'h0004;
  localparam int unsigned RefRegIrqStatus = 32'h0010;
  localparam int unsigned RefRegIrqMask = 32'h0014;
  localparam int unsigned RefRegFrames = 32'h0020;
  localparam int unsigned RefRegBadFrames = 32'h0024;
  localparam int unsigned RefRegMalformed = 32'h0028;
  localparam int unsigned RefRegMessages = 32'h002C;
  localparam int unsigned RefRegTruncated = 32'h0030;
  localparam int unsigned RefRegWheelBase = 32'h0400;
  localparam int unsigned RefRegFieldBase = 32'h1000;

  // Tenant block and its offsets
  localparam int unsigned RefRegTenantBase = 32'h2000;
  localparam int unsigned RefRegTenantStride = 32'h0400;
  localparam int unsigned RefTenCtrl = 32'h000;
  localparam int unsigned RefTenStatus = 32'h004;
  localparam int unsigned RefTenCommit = 32'h008;
  localparam int unsigned RefTenRowRange = 32'h010;
  localparam int unsigned RefTenSlotRange = 32'h014;
  localparam int unsigned RefTenLeafRange = 32'h018;
  localparam int unsigned RefTenWeight = 32'h020;
  localparam int unsigned RefTenOutWeight = 32'h024;
  localparam int unsigned RefTenBucketRate = 32'h028;
  localparam int unsigned RefTenBucketDepth = 32'h02C;
  localparam int unsigned RefTenFault = 32'h040;
  localparam int unsigned RefTenFaultAddr = 32'h044;
  localparam int unsigned RefTenSubscribed = 32'h080;
  localparam int unsigned RefTenDecisions = 32'h084;
  localparam int unsigned RefTenCancels = 32'h088;
  localparam int unsigned RefTenDropOverflow = 32'h08C;
  localparam int unsigned RefTenDropTruncated = 32'h090;
  localparam int unsigned RefTenDropFault = 32'h094;
  localparam int unsigned RefTenDropVoid = 32'h098;
  localparam int unsigned RefTenRows = 32'h09C;
  localparam int unsigned RefTenCompares = 32'h0A0;
  localparam int unsigned RefTenDescBase = 32'h100;
  localparam int unsigned RefTenDescStride = 32'h080;

  // Descriptor slot offsets
  localparam int unsigned RefDescTypeMask = 32'h00;
  localparam int unsigned RefDescNout = 32'h04;
  localparam int unsigned RefDescFeatureMask = 32'h08;
  localparam int unsigned RefDescFireClasses = 32'h0C;
  localparam int unsigned RefDescFireMinScore = 32'h10;
  localparam int unsigned RefDescFireMinMargin = 32'h14;
  localparam int unsigned RefDescRows = 32'h20;
  localparam int unsigned RefDescTrees = 32'h40;
  localparam int unsigned RefDescBase = 32'h60;

  // Load port map
  localparam longint unsigned RefLoadStaging = 64'h00000;
  localparam longint unsigned RefLoadRowCommit = 64'h08000;
  localparam longint unsigned RefLoadTreeTable = 64'h10000;
  localparam longint unsigned RefLoadLeaf = 64'h20000;

  // Block sizes, with the layout size in its own build
`ifdef UD_LAYOUT
  localparam int RefNumTenants = 2;
  localparam int RefNumTypes = 4;
  localparam int RefNumFields = 4;
  localparam int RefNumBanks = 2;
  localparam int RefNumRows = 4;
  localparam int RefNumLanes = 4;
  localparam int RefNumSlots = 4;
  localparam int RefNumLeafWords = 64;
`else
  localparam int RefNumTenants = 8;
  localparam int RefNumTypes = 16;
  localparam int RefNumFields = 32;
  localparam int RefNumBanks = 8;
  localparam int RefNumRows = 32;
  localparam int RefNumLanes = 32;
  localparam int RefNumSlots = 16;
  localparam int RefNumLeafWords = 512;
`endif
  localparam int RefSlotW = $clog2(RefNumSlots);
  localparam int RefMaxDepth = 6;
  localparam int RefMaxClasses = 8;
  localparam int RefScoreMax = 8388607;
  localparam int RefScoreMin = -8388608;
  localparam int RefMarginMax = 65535;
  /* verilator lint_on UNUSEDPARAM */

  typedef class ud_model;

  `include "ud_ref_rng.svh"
  `include "ud_ref_fields.svh"
  `include "ud_ref_model.svh"
  `include "ud_ref_block.svh"

  /* verilator lint_on DECLFILENAME */
  /* verilator lint_on UNDRIVEN */
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
