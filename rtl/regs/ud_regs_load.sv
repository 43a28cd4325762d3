// AXI4 table load port

module ud_regs_load
  import ud_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Write address
    input  logic                awvalid_i,
    output logic                awready_o,
    input  logic [AxiAddrW-1:0] awaddr_i,
    input  logic [         7:0] awlen_i,
    input  logic [         2:0] awsize_i,
    input  logic [         1:0] awburst_i,
    input  logic [  AxiIdW-1:0] awid_i,

    // Write data
    input  logic                  wvalid_i,
    output logic                  wready_o,
    input  logic [  AxiDataW-1:0] wdata_i,
    input  logic [AxiDataW/8-1:0] wstrb_i,
    input  logic                  wlast_i,

    // Write response
    output logic              bvalid_o,
    input  logic              bready_i,
    output logic [       1:0] bresp_o,
    output logic [AxiIdW-1:0] bid_o,

    // Table writes
    output ud_row_wr_t  row_wr_o,
    input  logic        row_wr_ready_i,
    output ud_tree_wr_t tree_wr_o,
    output ud_leaf_wr_t leaf_wr_o,
    input  logic        leaf_wr_ready_i
);

  // AXI encodings
  localparam logic [2:0] SizeWord = 3'd3;
  localparam logic [1:0] BurstFixed = 2'b00;
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlvErr = 2'b10;

  // Address map, one entry per eight bytes
  localparam int unsigned WordLsb = 3;
  localparam int unsigned StageTagLsb = WordLsb + LaneW;
  localparam int unsigned RowBankLsb = WordLsb + RowW;
  localparam int unsigned RowTagLsb = 15;
  localparam int unsigned TreeBankLsb = WordLsb + SlotW;
  localparam int unsigned TreeTagLsb = 16;
  localparam int unsigned LeafSubBit = WordLsb + LeafAddrW;
  localparam int unsigned LeafBankLsb = LeafSubBit + 1;
  localparam int unsigned LeafTagLsb = 17;
  localparam logic [AxiAddrW-StageTagLsb-1:0] StageTag = '0;
  localparam logic [AxiAddrW-RowTagLsb-1:0] RowTag = 5'b0_0001;
  localparam logic [AxiAddrW-TreeTagLsb-1:0] TreeTag = 4'b0001;
  localparam logic [AxiAddrW-LeafTagLsb-1:0] LeafTag = 3'b001;

  // Entry layouts
  localparam int unsigned NodeFeatureLsb = 32;
  localparam int unsigned NodePosLsb = 40;
  localparam int unsigned NodeTreeSelLsb = 48;
  localparam int unsigned NodeValidBit = 63;
  localparam int unsigned HdrW = $bits(ud_row_hdr_t);
  localparam int unsigned TreeClsLsb = 16;
  localparam int unsigned TreeDepthLsb = 24;
  localparam int unsigned NodeDataW = NodeW - 1;

  typedef enum logic [1:0] {
    LoadIdle,
    LoadData,
    LoadResp
  } load_state_e;

  load_state_e                              state_q;
  logic        [              AxiAddrW-1:0] addr_q;
  logic                                     fixed_q;
  logic                                     burst_bad_q;
  logic                                     refused_q;
  logic        [                AxiIdW-1:0] id_q;

  logic        [              NumLanes-1:0] stage_valid_q;
  logic        [             NodeDataW-1:0] stage_data_q   [NumLanes];
  logic        [             NumFields-1:0] stage_features;

  logic                                     row_valid_q;
  logic        [                 BankW-1:0] row_bank_q;
  logic        [                  RowW-1:0] row_row_q;
  ud_row_hdr_t                              row_hdr_q;
  logic        [             NumFields-1:0] row_features_q;
  ud_tree_wr_t                              tree_wr_q;
  ud_leaf_wr_t                              leaf_wr_q;

  logic                                     aw_take;
  logic                                     beat;
  logic                                     table_wait;
  logic                                     is_stage;
  logic                                     is_row;
  logic                                     is_tree;
  logic                                     is_leaf;
  logic                                     beat_ok;
  logic        [  RowTagLsb-RowBankLsb-1:0] row_bank;
  logic        [TreeTagLsb-TreeBankLsb-1:0] tree_bank;
  logic        [LeafTagLsb-LeafBankLsb-1:0] leaf_bank;
  ud_node_t                                 node;

  assign table_wait = row_valid_q || leaf_wr_q.valid;
  assign awready_o = rst_ni && (state_q == LoadIdle);
  assign wready_o = (state_q == LoadData) && !table_wait;
  assign aw_take = awvalid_i && awready_o;
  assign beat = wvalid_i && wready_o;

  // Decode the beat address
  assign row_bank = addr_q[RowTagLsb-1:RowBankLsb];
  assign tree_bank = addr_q[TreeTagLsb-1:TreeBankLsb];
  assign leaf_bank = addr_q[LeafTagLsb-1:LeafBankLsb];

  assign is_stage = (addr_q[AxiAddrW-1:StageTagLsb] == StageTag);
  assign is_row = (addr_q[AxiAddrW-1:RowTagLsb] == RowTag) && (32'(row_bank) < NumBanks);
  assign is_tree = (addr_q[AxiAddrW-1:TreeTagLsb] == TreeTag) && (32'(tree_bank) < NumBanks);
  assign is_leaf = (addr_q[AxiAddrW-1:LeafTagLsb] == LeafTag) && (32'(leaf_bank) < NumBanks);

  assign beat_ok = !burst_bad_q && (wstrb_i == '1) && (addr_q[WordLsb-1:0] == '0)
      && (is_stage || is_row || is_tree || is_leaf);

  // Unpack the node word
  always_comb begin
    node.threshold = wdata_i[KeyW-1:0];
    node.feature   = wdata_i[NodeFeatureLsb+:FeatW];
    node.pos       = wdata_i[NodePosLsb+:PosW];
    node.tree_sel  = wdata_i[NodeTreeSelLsb+:TreeSelW];
    node.valid     = wdata_i[NodeValidBit];
  end

  // Burst control
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= LoadIdle;
      fixed_q     <= 1'b0;
      burst_bad_q <= 1'b0;
      refused_q   <= 1'b0;
      id_q        <= '0;
    end else begin
      case (state_q)
        LoadIdle: begin
          if (aw_take) begin
            state_q     <= LoadData;
            fixed_q     <= (awburst_i == BurstFixed);
            burst_bad_q <= (awsize_i != SizeWord) || !(awburst_i inside {BurstFixed, BurstIncr});
            refused_q   <= 1'b0;
            id_q        <= awid_i;
          end
        end
        LoadData: begin
          if (beat) begin
            if (!beat_ok) begin
              refused_q <= 1'b1;
            end
            if (wlast_i) begin
              state_q <= LoadResp;
            end
          end
        end
        LoadResp: begin
          if (bvalid_o && bready_i) begin
            state_q <= LoadIdle;
          end
        end
        default: state_q <= LoadIdle;
      endcase
    end
  end

  // Burst address, read only in LoadData and loaded on entry to it, so it is not reset
  always_ff @(posedge clk_i) begin
    if (aw_take) begin
      addr_q <= awaddr_i;
    end else if (beat && !fixed_q) begin
      addr_q <= {addr_q[AxiAddrW-1:WordLsb] + 1'b1, {WordLsb{1'b0}}};
    end
  end

  // Hold the response until the last table write has landed
  // A COMMIT written after the response then never races a row that still waits for its RAM.
  assign bvalid_o = (state_q == LoadResp) && !table_wait;
  assign bresp_o  = refused_q ? RespSlvErr : RespOkay;
  assign bid_o    = id_q;

  // Staging lanes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= '0;
    end else if (row_valid_q && row_wr_ready_i) begin
      stage_valid_q <= '0;
    end else if (beat && beat_ok && is_stage) begin
      stage_valid_q[addr_q[WordLsb+:LaneW]] <= node.valid;
    end
  end

  // Node payload is gated by its lane valid bit and needs no reset.
  for (genvar l = 0; l < NumLanes; l++) begin : g_stage
    always_ff @(posedge clk_i) begin
      if (beat && beat_ok && is_stage && (addr_q[WordLsb+:LaneW] == LaneW'(l))) begin
        stage_data_q[l] <= node[NodeDataW-1:0];
      end
    end
  end

  // Collect the features of the staged lanes
  always_comb begin
    stage_features = '0;
    for (int l = 0; l < NumLanes; l++) begin
      if (stage_valid_q[l]) begin
        stage_features[stage_data_q[l][KeyW+:FeatW]] = 1'b1;
      end
    end
  end

  // Row commit
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_valid_q    <= 1'b0;
      row_bank_q     <= '0;
      row_row_q      <= '0;
      row_hdr_q      <= '0;
      row_features_q <= '0;
    end else if (row_valid_q) begin
      if (row_wr_ready_i) begin
        row_valid_q <= 1'b0;
      end
    end else if (beat && beat_ok && is_row) begin
      row_valid_q    <= 1'b1;
      row_bank_q     <= BankW'(row_bank);
      row_row_q      <= addr_q[WordLsb+:RowW];
      row_hdr_q      <= wdata_i[HdrW-1:0];
      row_features_q <= stage_features;
    end
  end

  always_comb begin
    row_wr_o.valid        = row_valid_q;
    row_wr_o.bank         = row_bank_q;
    row_wr_o.row          = row_row_q;
    row_wr_o.hdr          = row_hdr_q;
    row_wr_o.feature_mask = row_features_q;
    for (int l = 0; l < NumLanes; l++) begin
      row_wr_o.nodes[l] = {stage_valid_q[l], stage_data_q[l]};
    end
  end

  // Tree entry, a single-cycle pulse
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tree_wr_q <= '0;
    end else begin
      tree_wr_q.valid <= beat && beat_ok && is_tree;
      if (beat && beat_ok && is_tree) begin
        tree_wr_q.bank           <= BankW'(tree_bank);
        tree_wr_q.slot           <= addr_q[WordLsb+:SlotW];
        tree_wr_q.tree.leaf_base <= wdata_i[LeafAddrW-1:0];
        tree_wr_q.tree.cls       <= wdata_i[TreeClsLsb+:ClassW];
        tree_wr_q.tree.depth     <= wdata_i[TreeDepthLsb+:DepthW];
      end
    end
  end

  assign tree_wr_o = tree_wr_q;

  // Leaf word, held until taken
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      leaf_wr_q <= '0;
    end else if (leaf_wr_q.valid) begin
      if (leaf_wr_ready_i) begin
        leaf_wr_q.valid <= 1'b0;
      end
    end else if (beat && beat_ok && is_leaf) begin
      leaf_wr_q.valid <= 1'b1;
      leaf_wr_q.bank  <= BankW'(leaf_bank);
      leaf_wr_q.sub   <= addr_q[LeafSubBit];
      leaf_wr_q.addr  <= addr_q[WordLsb+:LeafAddrW];
      leaf_wr_q.value <= wdata_i[LeafValW-1:0];
    end
  end

  assign leaf_wr_o = leaf_wr_q;

`ifndef SYNTHESIS
  // Beat count of the open burst
  logic [7:0] len_q;
  logic [7:0] beats_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      len_q   <= '0;
      beats_q <= '0;
    end else if (aw_take) begin
      len_q   <= awlen_i;
      beats_q <= '0;
    end else if (beat) begin
      beats_q <= beats_q + 1'b1;
    end
  end

  // Checks
  // The checks sample the reset only to disable themselves.
  // verilator lint_off SYNCASYNCNET
  a_wlast_at_len :
  assert property (@(posedge clk_i) disable iff (!rst_ni) beat |-> (wlast_i == (beats_q == len_q)))
  else $error("ud_regs_load: wlast does not match awlen");

  a_aw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      awvalid_i && !awready_o |=> awvalid_i && $stable(
      awaddr_i
  ) && $stable(
      awlen_i
  ) && $stable(
      awsize_i
  ) && $stable(
      awburst_i
  ) && $stable(
      awid_i
  ))
  else $error("ud_regs_load: write address changed before it was taken");

  a_w_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wvalid_i && !wready_o |=> wvalid_i && $stable(
      wdata_i
  ) && $stable(
      wstrb_i
  ) && $stable(
      wlast_i
  ))
  else $error("ud_regs_load: write data changed before it was taken");

  a_b_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      bvalid_o && !bready_i |=> bvalid_o && $stable(
      bresp_o
  ) && $stable(
      bid_o
  ))
  else $error("ud_regs_load: response changed before it was taken");

  a_one_burst :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0({awready_o, wready_o, bvalid_o}))
  else $error("ud_regs_load: more than one burst open");

  a_row_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      row_wr_o.valid && !row_wr_ready_i |=> row_wr_o.valid && $stable(
      row_wr_o
  ))
  else $error("ud_regs_load: row write changed while waiting");

  a_leaf_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      leaf_wr_o.valid && !leaf_wr_ready_i |=> leaf_wr_o.valid && $stable(
      leaf_wr_o
  ))
  else $error("ud_regs_load: leaf write changed while waiting");

  a_no_beat_while_waiting :
  assert property (@(posedge clk_i) disable iff (!rst_ni) table_wait |-> !wready_o)
  else $error("ud_regs_load: beat taken while a table write waits");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
