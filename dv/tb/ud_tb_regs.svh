// Register map and sizes

// Global registers
localparam int unsigned RegId = 32'h0000;
localparam int unsigned RegVersion = 32'h0004;
localparam int unsigned RegIrqStatus = 32'h0010;
localparam int unsigned RegIrqMask = 32'h0014;
localparam int unsigned RegFrames = 32'h0020;
localparam int unsigned RegBadFrames = 32'h0024;
localparam int unsigned RegMalformed = 32'h0028;
localparam int unsigned RegMessages = 32'h002C;
localparam int unsigned RegTruncated = 32'h0030;
localparam int unsigned RegWheelBase = 32'h0400;
localparam int unsigned RegFieldBase = 32'h1000;

// Tenant block
localparam int unsigned RegTenantBase = 32'h2000;
localparam int unsigned RegTenantStride = 32'h0400;
localparam int unsigned TenCtrl = 32'h000;
localparam int unsigned TenStatus = 32'h004;
localparam int unsigned TenCommit = 32'h008;
localparam int unsigned TenRowRange = 32'h010;
localparam int unsigned TenSlotRange = 32'h014;
localparam int unsigned TenLeafRange = 32'h018;
localparam int unsigned TenWeight = 32'h020;
localparam int unsigned TenOutWeight = 32'h024;
localparam int unsigned TenBucketRate = 32'h028;
localparam int unsigned TenBucketDepth = 32'h02C;
localparam int unsigned TenFault = 32'h040;
localparam int unsigned TenFaultAddr = 32'h044;
localparam int unsigned TenSubscribed = 32'h080;
localparam int unsigned TenDecisions = 32'h084;
localparam int unsigned TenCancels = 32'h088;
localparam int unsigned TenDropOverflow = 32'h08C;
localparam int unsigned TenDropTruncated = 32'h090;
localparam int unsigned TenDropFault = 32'h094;
localparam int unsigned TenDropVoid = 32'h098;
localparam int unsigned TenRows = 32'h09C;
localparam int unsigned TenCompares = 32'h0A0;
localparam int unsigned TenDescBase = 32'h100;

// Descriptor slot
localparam int unsigned DescTypeMask = 32'h00;

// Load port
localparam longint unsigned LoadLeaf = 64'h20000;

// Sizes
localparam int NumTenants = ud_pkg::NumTenants;
localparam int NumTypes = ud_pkg::NumTypes;
localparam int NumFields = ud_pkg::NumFields;
localparam int NumBanks = ud_pkg::NumBanks;
localparam int NumRows = ud_pkg::NumRows;
localparam int NumSlots = ud_pkg::NumSlots;
localparam int LeafWords = ud_pkg::LeafWords;
localparam int ScoreMax = 8388607;
localparam int ScoreMin = -8388608;
