// AXI4 master model of one tile

module tb_axi_master
  import bk_axi_pkg::*;
  import tb_axi_pkg::*;
#(
  parameter int unsigned TILE   = 0,
  parameter int unsigned DATA_W = 64,
  parameter int unsigned ADDR_W = 40,
  parameter int unsigned ID_W   = 6
) (
  input  logic                clk_i,
  input  logic                rst_ni,
  output logic                awvalid_o,
  input  logic                awready_i,
  output logic [    ID_W-1:0] awid_o,
  output logic [  ADDR_W-1:0] awaddr_o,
  output logic [         7:0] awlen_o,
  output logic [         2:0] awsize_o,
  output logic [         1:0] awburst_o,
  output logic                awlock_o,
  output logic [         3:0] awcache_o,
  output logic [         2:0] awprot_o,
  output logic [         3:0] awqos_o,
  output logic [         3:0] awregion_o,
  output logic                wvalid_o,
  input  logic                wready_i,
  output logic [  DATA_W-1:0] wdata_o,
  output logic [DATA_W/8-1:0] wstrb_o,
  output logic                wlast_o,
  input  logic                bvalid_i,
  output logic                bready_o,
  input  logic [    ID_W-1:0] bid_i,
  input  logic [         1:0] bresp_i,
  output logic                arvalid_o,
  input  logic                arready_i,
  output logic [    ID_W-1:0] arid_o,
  output logic [  ADDR_W-1:0] araddr_o,
  output logic [         7:0] arlen_o,
  output logic [         2:0] arsize_o,
  output logic [         1:0] arburst_o,
  output logic                arlock_o,
  output logic [         3:0] arcache_o,
  output logic [         2:0] arprot_o,
  output logic [         3:0] arqos_o,
  output logic [         3:0] arregion_o,
  input  logic                rvalid_i,
  output logic                rready_o,
  input  logic [    ID_W-1:0] rid_i,
  input  logic [  DATA_W-1:0] rdata_i,
  input  logic [         1:0] rresp_i,
  input  logic                rlast_i
);

  axi_txn          w_queue       [$];
  int unsigned     w_beat;
  int unsigned     w_gap;
  bit              w_gap_drawn;
  bit              w_taken;
  bit              aw_taken;
  bit              ar_taken;
  longint unsigned aw_handshakes;
  longint unsigned w_handshakes;
  longint unsigned ar_handshakes;

  // Drive known values from time zero, so that no X reaches the block in reset
  initial begin
    awvalid_o = 1'b0;
    wvalid_o  = 1'b0;
    arvalid_o = 1'b0;
    bready_o  = 1'b0;
    rready_o  = 1'b0;
    void'(drive_idle());
  end

  function automatic bit ready_to_issue(axi_txn txn);
    return cycle >= txn.not_before && (txn.after == null || txn.after.answered);
  endfunction

  // Sample the handshakes
  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (awvalid_o && awready_i) begin
        env.accept(env.aw_queue[TILE].pop_front());
        aw_taken = 1'b1;
        aw_handshakes++;
      end
      if (arvalid_o && arready_i) begin
        env.accept(env.ar_queue[TILE].pop_front());
        ar_taken = 1'b1;
        ar_handshakes++;
      end
      if (wvalid_o && wready_i) begin
        w_taken     = 1'b1;
        w_gap_drawn = 1'b0;
        w_handshakes++;
        if (++w_beat == w_queue[0].beats()) begin
          void'(w_queue.pop_front());
          w_beat = 0;
        end
      end
      if (bvalid_i && bready_o) env.write_answer(TILE, int'(bid_i), axi_resp_e'(bresp_i));
      if (rvalid_i && rready_o) begin
        env.read_beat(TILE, int'(rid_i), data_t'(rdata_i), axi_resp_e'(rresp_i), rlast_i);
      end
    end
  end

  // Drive the channels between clock edges
  always @(negedge clk_i) begin
    if (!rst_ni) begin
      awvalid_o = 1'b0;
      wvalid_o  = 1'b0;
      arvalid_o = 1'b0;
      bready_o  = 1'b0;
      rready_o  = 1'b0;
      w_queue.delete();
      w_beat      = 0;
      w_gap_drawn = 1'b0;
    end else begin
      drive_aw();
      drive_w();
      drive_ar();
      bready_o = $urandom_range(99) < env.master_knobs[TILE].bready_pct;
      rready_o = $urandom_range(99) < env.master_knobs[TILE].rready_pct;
    end
    aw_taken = 1'b0;
    ar_taken = 1'b0;
    w_taken  = 1'b0;
  end

  function automatic bit drive_idle();
    awid_o     = ID_W'($urandom);
    awaddr_o   = ADDR_W'({$urandom, $urandom});
    awlen_o    = 8'($urandom);
    awsize_o   = 3'($urandom);
    awburst_o  = 2'($urandom);
    awlock_o   = 1'($urandom);
    awcache_o  = 4'($urandom);
    awprot_o   = 3'($urandom);
    awqos_o    = 4'($urandom);
    awregion_o = 4'($urandom);
    arid_o     = ID_W'($urandom);
    araddr_o   = ADDR_W'({$urandom, $urandom});
    arlen_o    = 8'($urandom);
    arsize_o   = 3'($urandom);
    arburst_o  = 2'($urandom);
    arlock_o   = 1'($urandom);
    arcache_o  = 4'($urandom);
    arprot_o   = 3'($urandom);
    arqos_o    = 4'($urandom);
    arregion_o = 4'($urandom);
    wdata_o    = DATA_W'({8{$urandom}});
    wstrb_o    = (DATA_W / 8)'({$urandom});
    wlast_o    = 1'($urandom);
    return 1'b1;
  endfunction

  function automatic void drive_aw();
    axi_txn txn;
    if (awvalid_o && !aw_taken) return;
    awvalid_o  = 1'b0;
    awid_o     = ID_W'($urandom);
    awaddr_o   = ADDR_W'({$urandom, $urandom});
    awlen_o    = 8'($urandom);
    awsize_o   = 3'($urandom);
    awburst_o  = 2'($urandom);
    awlock_o   = 1'($urandom);
    awcache_o  = 4'($urandom);
    awprot_o   = 3'($urandom);
    awqos_o    = 4'($urandom);
    awregion_o = 4'($urandom);
    if (env.aw_queue[TILE].size() == 0) return;
    txn = env.aw_queue[TILE][0];
    if (!ready_to_issue(txn)) return;
    if (!txn.issued) begin
      txn.issued = 1'b1;
      w_queue.push_back(txn);
    end
    awvalid_o  = 1'b1;
    awid_o     = ID_W'(txn.id);
    awaddr_o   = ADDR_W'(txn.addr);
    awlen_o    = 8'(txn.len);
    awsize_o   = 3'(txn.size);
    awburst_o  = txn.burst;
    awlock_o   = txn.lock;
    awcache_o  = txn.cache;
    awprot_o   = txn.prot;
    awqos_o    = txn.qos;
    awregion_o = txn.region;
  endfunction

  function automatic void drive_ar();
    axi_txn txn;
    if (arvalid_o && !ar_taken) return;
    arvalid_o  = 1'b0;
    arid_o     = ID_W'($urandom);
    araddr_o   = ADDR_W'({$urandom, $urandom});
    arlen_o    = 8'($urandom);
    arsize_o   = 3'($urandom);
    arburst_o  = 2'($urandom);
    arlock_o   = 1'($urandom);
    arcache_o  = 4'($urandom);
    arprot_o   = 3'($urandom);
    arqos_o    = 4'($urandom);
    arregion_o = 4'($urandom);
    if (env.ar_queue[TILE].size() == 0) return;
    txn = env.ar_queue[TILE][0];
    if (!ready_to_issue(txn)) return;
    txn.issued = 1'b1;
    arvalid_o  = 1'b1;
    arid_o     = ID_W'(txn.id);
    araddr_o   = ADDR_W'(txn.addr);
    arlen_o    = 8'(txn.len);
    arsize_o   = 3'(txn.size);
    arburst_o  = txn.burst;
    arlock_o   = txn.lock;
    arcache_o  = txn.cache;
    arprot_o   = txn.prot;
    arqos_o    = txn.qos;
    arregion_o = txn.region;
  endfunction

  // W beats in AW order, with gaps, a wait for an own read and a pause at one beat
  function automatic void drive_w();
    axi_txn txn;
    if (wvalid_o && !w_taken) return;
    wvalid_o = 1'b0;
    wdata_o  = DATA_W'({8{$urandom}});
    wstrb_o  = (DATA_W / 8)'({$urandom});
    wlast_o  = 1'($urandom);
    if (w_queue.size() == 0) return;
    txn = w_queue[0];
    if (!txn.accepted && !env.master_knobs[TILE].w_early) return;
    if (w_beat == 0 && txn.w_after != null && !txn.w_after.answered) return;
    if (!w_gap_drawn) begin
      w_gap_drawn = 1'b1;
      w_gap = ($urandom_range(99) < env.master_knobs[TILE].w_gap_pct) ? $urandom_range(4, 1) : 0;
      if (int'(w_beat) == txn.w_pause_beat) w_gap += txn.w_pause_cycles;
    end
    if (w_gap != 0) begin
      w_gap--;
      return;
    end
    if (int'(w_beat) == txn.w_pause_beat && env.w_hold[TILE]) return;
    wvalid_o = 1'b1;
    wdata_o  = txn.data[w_beat][DATA_W-1:0];
    wstrb_o  = txn.strb[w_beat][DATA_W/8-1:0];
    wlast_o  = (w_beat == txn.len);
  endfunction

endmodule
