// AXI4 port protocol checks

module tb_axi_check
  import tb_axi_pkg::*;
#(
  parameter string       NAME   = "port",
  parameter int unsigned DATA_W = 64,
  parameter int unsigned ADDR_W = 40,
  parameter int unsigned ID_W   = 6
) (
  input logic                clk_i,
  input logic                rst_ni,
  input logic                awvalid,
  input logic                awready,
  input logic [    ID_W-1:0] awid,
  input logic [  ADDR_W-1:0] awaddr,
  input logic [         7:0] awlen,
  input logic [         2:0] awsize,
  input logic [         1:0] awburst,
  input logic                awlock,
  input logic [         3:0] awcache,
  input logic [         2:0] awprot,
  input logic [         3:0] awqos,
  input logic [         3:0] awregion,
  input logic                wvalid,
  input logic                wready,
  input logic [  DATA_W-1:0] wdata,
  input logic [DATA_W/8-1:0] wstrb,
  input logic                wlast,
  input logic                bvalid,
  input logic                bready,
  input logic [    ID_W-1:0] bid,
  input logic [         1:0] bresp,
  input logic                arvalid,
  input logic                arready,
  input logic [    ID_W-1:0] arid,
  input logic [  ADDR_W-1:0] araddr,
  input logic [         7:0] arlen,
  input logic [         2:0] arsize,
  input logic [         1:0] arburst,
  input logic                arlock,
  input logic [         3:0] arcache,
  input logic [         2:0] arprot,
  input logic [         3:0] arqos,
  input logic [         3:0] arregion,
  input logic                rvalid,
  input logic                rready,
  input logic [    ID_W-1:0] rid,
  input logic [  DATA_W-1:0] rdata,
  input logic [         1:0] rresp,
  input logic                rlast
);

  int unsigned aw_lens    [$];
  int unsigned aw_ids     [$];
  int unsigned w_bursts   [$];
  int unsigned w_count;
  int unsigned writes_done[int];
  int unsigned read_lens  [int] [$];
  int unsigned read_count [int];

  // A valid stays up, with its payload, until the handshake
  property held(valid, ready, payload);
    @(posedge clk_i) disable iff (!rst_ni) valid && !ready |=> valid && $stable(
        payload
    );
  endproperty

  aw_held :
  assert property (held(
      awvalid,
      awready,
      {
        awid, awaddr, awlen, awsize, awburst, awlock, awcache, awprot, awqos, awregion
      }
  ))
  else fail($sformatf("%s: AW dropped or changed before AWREADY", NAME));

  w_held :
  assert property (held(wvalid, wready, {wdata, wstrb, wlast}))
  else fail($sformatf("%s: W dropped or changed before WREADY", NAME));

  b_held :
  assert property (held(bvalid, bready, {bid, bresp}))
  else fail($sformatf("%s: B dropped or changed before BREADY", NAME));

  ar_held :
  assert property (held(
      arvalid,
      arready,
      {
        arid, araddr, arlen, arsize, arburst, arlock, arcache, arprot, arqos, arregion
      }
  ))
  else fail($sformatf("%s: AR dropped or changed before ARREADY", NAME));

  r_held :
  assert property (held(rvalid, rready, {rid, rdata, rresp, rlast}))
  else fail($sformatf("%s: R dropped or changed before RREADY", NAME));

  // WLAST on the last beat of each AW, B only for a finished write, RLAST per ID
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      aw_lens.delete();
      aw_ids.delete();
      w_bursts.delete();
      w_count = 0;
      writes_done.delete();
      read_lens.delete();
      read_count.delete();
    end else begin
      if (awvalid && awready) begin
        aw_lens.push_back(awlen);
        aw_ids.push_back(awid);
      end
      if (wvalid && wready) begin
        w_count++;
        if (wlast) begin
          w_bursts.push_back(w_count);
          w_count = 0;
        end
      end
      while (aw_lens.size() != 0 && w_bursts.size() != 0) begin
        automatic int unsigned length = aw_lens.pop_front();
        automatic int unsigned id = aw_ids.pop_front();
        automatic int unsigned beats = w_bursts.pop_front();
        if (beats != length + 1) begin
          fail($sformatf(
               "%s: WLAST on beat %0d of a %0d-beat write of ID %0d", NAME, beats, length + 1, id));
        end
        writes_done[id] = writes_done.exists(id) ? writes_done[id] + 1 : 1;
      end
      if (aw_lens.size() != 0 && w_bursts.size() == 0 && w_count > aw_lens[0] + 1) begin
        fail($sformatf("%s: no WLAST by beat %0d of a %0d-beat write", NAME, w_count, aw_lens[0] + 1
             ));
        w_count = 0;
      end
      if (bvalid && bready) begin
        if (!writes_done.exists(bid) || writes_done[bid] == 0) begin
          fail($sformatf("%s: B for ID 0x%0h with no finished write", NAME, bid));
        end else begin
          writes_done[bid]--;
        end
      end
      if (arvalid && arready) read_lens[arid].push_back(arlen);
      if (rvalid && rready) begin
        if (!read_lens.exists(rid) || read_lens[rid].size() == 0) begin
          fail($sformatf("%s: R for ID 0x%0h with no read outstanding", NAME, rid));
        end else begin
          read_count[rid] = read_count.exists(rid) ? read_count[rid] + 1 : 1;
          if (rlast != (read_count[rid] == read_lens[rid][0] + 1)) begin
            fail($sformatf(
                 "%s: RLAST %0b on beat %0d of a %0d-beat read of ID 0x%0h",
                 NAME,
                 rlast,
                 read_count[rid],
                 read_lens[rid][0] + 1,
                 rid
                 ));
          end
          if (rlast || read_count[rid] == read_lens[rid][0] + 1) begin
            void'(read_lens[rid].pop_front());
            read_count[rid] = 0;
          end
        end
      end
    end
  end

endmodule
