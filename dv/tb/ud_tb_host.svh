// Host on the APB and AXI load ports

class ud_tb_host;
  virtual ud_tb_if vif;
  ud_rng rng;
  ud_tb_log log;

  // Pacing of the load port
  int w_gap_pct = 0;
  int b_delay_max = 0;
  int apb_timeout = 64;
  int axi_timeout = 20000;

  longint unsigned apb_accesses;
  longint unsigned axi_bursts;

  function new(virtual ud_tb_if vif, ud_rng rng, ud_tb_log log);
    this.vif = vif;
    this.rng = rng;
    this.log = log;
  endfunction

  // One APB transfer, setup phase in the next cycle
  task apb_access(bit write, int unsigned addr, int unsigned wdata, bit [3:0] strb,
                  output int unsigned rdata, output bit slverr);
    int waits;
    @(posedge vif.clk);
    vif.apb_psel    <= 1'b1;
    vif.apb_penable <= 1'b0;
    vif.apb_pwrite  <= write;
    vif.apb_paddr   <= ApbAddrW'(addr);
    vif.apb_pwdata  <= write ? wdata : rng.next();
    vif.apb_pstrb   <= strb;
    vif.apb_pprot   <= 3'(rng.next());

    @(posedge vif.clk);
    vif.apb_penable <= 1'b1;

    // The block adds no wait states, so pready is expected in the first access cycle
    waits = 0;
    do begin
      @(posedge vif.clk);
      waits++;
    end while (vif.apb_pready !== 1'b1 && waits < apb_timeout);
    if (vif.apb_pready !== 1'b1) begin
      log.error($sformatf("apb: no pready for %s at 0x%04h", write ? "write" : "read", addr));
    end else if (waits != 1) begin
      log.error($sformatf("apb: %0d wait states at 0x%04h", waits - 1, addr));
    end
    rdata  = vif.apb_prdata;
    slverr = vif.apb_pslverr;
    vif.apb_psel    <= 1'b0;
    vif.apb_penable <= 1'b0;
    apb_accesses++;
  endtask

  task apb_write(int unsigned addr, int unsigned data, output bit slverr);
    int unsigned rdata;
    apb_access(1'b1, addr, data, 4'hF, rdata, slverr);
  endtask

  task apb_read(int unsigned addr, output int unsigned data, output bit slverr);
    apb_access(1'b0, addr, 0, 4'h0, data, slverr);
  endtask

  // Write that must complete without an error
  task write(int unsigned addr, int unsigned data);
    bit slverr;
    apb_write(addr, data, slverr);
    if (slverr) log.error($sformatf("apb: write 0x%08h to 0x%04h refused", data, addr));
  endtask

  task read(int unsigned addr, output int unsigned data);
    bit slverr;
    apb_read(addr, data, slverr);
    if (slverr) log.error($sformatf("apb: read of 0x%04h refused", addr));
  endtask

  // One AXI write burst, address and data channels in parallel
  task axi_burst(longint unsigned addr, longint unsigned data[$], bit fixed, output bit [1:0] resp,
                 input bit [7:0] strb = 8'hFF, input bit [2:0] size = 3'd3,
                 input bit [1:0] burst = 2'b11);
    bit [AxiIdW-1:0] id = AxiIdW'(rng.next());
    int beats = data.size();
    int waits;
    bit [1:0] burst_type = (burst != 2'b11) ? burst : (fixed ? 2'b00 : 2'b01);

    fork
      // Address channel
      begin
        @(posedge vif.clk);
        vif.load_awvalid <= 1'b1;
        vif.load_awaddr  <= AxiAddrW'(addr);
        vif.load_awlen   <= 8'(beats - 1);
        vif.load_awsize  <= size;
        vif.load_awburst <= burst_type;
        vif.load_awid    <= id;
        waits = 0;
        do begin
          @(posedge vif.clk);
          waits++;
        end while (vif.load_awready !== 1'b1 && waits < axi_timeout);
        if (vif.load_awready !== 1'b1) log.error($sformatf("axi: no awready at 0x%05h", addr));
        vif.load_awvalid <= 1'b0;
        vif.load_awaddr  <= AxiAddrW'(rng.next());
      end

      // Data channel, with optional bubbles
      begin
        int sent = 0;
        int stalls = 0;
        bit driven = 1'b0;
        while (sent < beats && stalls < axi_timeout) begin
          @(posedge vif.clk);
          if (driven && vif.load_wready === 1'b1) begin
            sent++;
            driven = 1'b0;
            stalls = 0;
          end else if (driven) begin
            stalls++;
          end
          if (sent < beats && !driven) begin
            if (rng.chance(w_gap_pct)) begin
              vif.load_wvalid <= 1'b0;
            end else begin
              vif.load_wvalid <= 1'b1;
              vif.load_wdata  <= data[sent];
              vif.load_wstrb  <= strb;
              vif.load_wlast  <= (sent == beats - 1);
              driven = 1'b1;
            end
          end else if (sent == beats) begin
            vif.load_wvalid <= 1'b0;
            vif.load_wlast  <= 1'b0;
          end
        end
        if (sent < beats) begin
          log.error($sformatf("axi: wready stuck low at beat %0d of burst 0x%05h", sent, addr));
          vif.load_wvalid <= 1'b0;
        end
      end
    join

    // Response channel
    if (b_delay_max > 0) repeat (rng.range(0, b_delay_max)) @(posedge vif.clk);
    @(posedge vif.clk);
    vif.load_bready <= 1'b1;
    waits = 0;
    do begin
      @(posedge vif.clk);
      waits++;
    end while (vif.load_bvalid !== 1'b1 && waits < axi_timeout);
    vif.load_bready <= 1'b0;
    if (vif.load_bvalid !== 1'b1) begin
      log.error($sformatf("axi: no write response for burst 0x%05h", addr));
      resp = 2'b11;
    end else begin
      resp = vif.load_bresp;
      if (vif.load_bid !== id) log.error($sformatf("axi: bid %0d, expected %0d", vif.load_bid, id));
    end
    axi_bursts++;
  endtask

  // Write a list of table entries as INCR bursts over runs of consecutive addresses
  task load_tables(longint unsigned addr[$], longint unsigned data[$]);
    int start = 0;
    while (start < addr.size()) begin
      int len = 1;
      longint unsigned chunk[$];
      bit [1:0] resp;
      bit fixed;
      while (start + len < addr.size() && len < 256 &&
             addr[start+len] == addr[start+len-1] + 8 && addr[start+len][11:0] != 0)
      len++;
      for (int i = 0; i < len; i++) chunk.push_back(data[start+i]);
      fixed = (len == 1) && rng.range(0, 1) == 1;
      axi_burst(addr[start], chunk, fixed, resp);
      if (resp != 2'b00)
        log.error($sformatf("axi: burst of %0d at 0x%05h answered %0d", len, addr[start], resp));
      start += len;
    end
  endtask
endclass
