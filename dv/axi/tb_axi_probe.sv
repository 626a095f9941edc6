// Crossing latency probe of the AXI top

module tb_axi_probe
  import tb_axi_pkg::*;
#(
  parameter int unsigned TILES = 16
) (
  input logic             clk_i,
  input logic             rst_ni,
  input logic [TILES-1:0] req_inj_valid,
  input logic [TILES-1:0] req_inj_ready,
  input logic [TILES-1:0] req_inj_last,
  input logic [TILES-1:0] req_ej_valid,
  input logic [TILES-1:0] req_ej_ready,
  input logic [TILES-1:0] req_ej_last,
  input logic [TILES-1:0] rsp_inj_valid,
  input logic [TILES-1:0] rsp_inj_ready,
  input logic [TILES-1:0] rsp_inj_last,
  input logic [TILES-1:0] rsp_ej_valid,
  input logic [TILES-1:0] rsp_ej_ready,
  input logic [TILES-1:0] rsp_ej_last,
  input logic [TILES-1:0] s_arvalid,
  input logic [TILES-1:0] s_arready,
  input logic [TILES-1:0] s_wvalid,
  input logic [TILES-1:0] s_wready,
  input logic [TILES-1:0] s_wlast,
  input logic [TILES-1:0] s_rvalid,
  input logic [TILES-1:0] s_bvalid,
  input logic [TILES-1:0] m_arvalid,
  input logic [TILES-1:0] m_awvalid,
  input logic [TILES-1:0] m_rvalid,
  input logic [TILES-1:0] m_rready,
  input logic [TILES-1:0] m_rlast,
  input logic [TILES-1:0] m_bvalid,
  input logic [TILES-1:0] m_bready
);

  // Start cycle of each crossing per tile, or -1
  longint             start            [4][TILES];
  logic   [TILES-1:0] req_inj_body;
  logic   [TILES-1:0] req_ej_body;
  logic   [TILES-1:0] rsp_inj_body;
  logic   [TILES-1:0] rsp_ej_body;
  logic   [TILES-1:0] m_arvalid_before;
  logic   [TILES-1:0] m_awvalid_before;
  logic   [TILES-1:0] s_rvalid_before;
  logic   [TILES-1:0] s_bvalid_before;

  initial begin
    probe_bound = 1'b1;
    foreach (start[crossing, tile]) start[crossing][tile] = -1;
  end

  function automatic void finish(int unsigned crossing, int unsigned tile);
    if (start[crossing][tile] >= 0) begin
      latency_samples[crossing].push_back(int'(cycle - start[crossing][tile]));
      start[crossing][tile] = -1;
    end
  endfunction

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      req_inj_body <= '0;
      req_ej_body  <= '0;
      rsp_inj_body <= '0;
      rsp_ej_body  <= '0;
    end else begin
      for (int unsigned tile = 0; tile < TILES; tile++) begin
        // AR handshake or last W beat to the request head offered
        if ((s_arvalid[tile] && s_arready[tile]) || (s_wvalid[tile] && s_wready[tile]
                                                     && s_wlast[tile])) begin
          start[0][tile] = longint'(cycle);
        end
        if (req_inj_valid[tile] && !req_inj_body[tile]) finish(0, tile);

        // Request head ejected to AR or AW at the slave
        if (req_ej_valid[tile] && req_ej_ready[tile] && !req_ej_body[tile]) begin
          start[1][tile] = longint'(cycle);
        end
        if ((m_arvalid[tile] && !m_arvalid_before[tile])
            || (m_awvalid[tile] && !m_awvalid_before[tile])) begin
          finish(1, tile);
        end

        // Last R beat or B at the slave to the response head offered
        if ((m_rvalid[tile] && m_rready[tile] && m_rlast[tile])
            || (m_bvalid[tile] && m_bready[tile])) begin
          start[2][tile] = longint'(cycle);
        end
        if (rsp_inj_valid[tile] && !rsp_inj_body[tile]) finish(2, tile);

        // Response head ejected to the first R beat or B at the master
        if (rsp_ej_valid[tile] && rsp_ej_ready[tile] && !rsp_ej_body[tile]) begin
          start[3][tile] = longint'(cycle);
        end
        if ((s_rvalid[tile] && !s_rvalid_before[tile]) || (s_bvalid[tile]
                                                           && !s_bvalid_before[tile])) begin
          finish(3, tile);
        end
      end
      for (int unsigned tile = 0; tile < TILES; tile++) begin
        if (req_inj_valid[tile] && req_inj_ready[tile]) req_inj_body[tile] <= !req_inj_last[tile];
        if (req_ej_valid[tile] && req_ej_ready[tile]) req_ej_body[tile] <= !req_ej_last[tile];
        if (rsp_inj_valid[tile] && rsp_inj_ready[tile]) rsp_inj_body[tile] <= !rsp_inj_last[tile];
        if (rsp_ej_valid[tile] && rsp_ej_ready[tile]) rsp_ej_body[tile] <= !rsp_ej_last[tile];
      end
    end
    m_arvalid_before <= m_arvalid;
    m_awvalid_before <= m_awvalid;
    s_rvalid_before  <= s_rvalid;
    s_bvalid_before  <= s_bvalid;
  end

endmodule

bind tb_axi_noc tb_axi_probe #(
  .TILES(TILES)
) u_probe (
  .clk_i        (clk),
  .rst_ni       (rst_n),
  .req_inj_valid(dut.u_req_mesh.inj_tvalid_i),
  .req_inj_ready(dut.u_req_mesh.inj_tready_o),
  .req_inj_last (dut.u_req_mesh.inj_tlast_i),
  .req_ej_valid (dut.u_req_mesh.ej_tvalid_o),
  .req_ej_ready (dut.u_req_mesh.ej_tready_i),
  .req_ej_last  (dut.u_req_mesh.ej_tlast_o),
  .rsp_inj_valid(dut.u_rsp_mesh.inj_tvalid_i),
  .rsp_inj_ready(dut.u_rsp_mesh.inj_tready_o),
  .rsp_inj_last (dut.u_rsp_mesh.inj_tlast_i),
  .rsp_ej_valid (dut.u_rsp_mesh.ej_tvalid_o),
  .rsp_ej_ready (dut.u_rsp_mesh.ej_tready_i),
  .rsp_ej_last  (dut.u_rsp_mesh.ej_tlast_o),
  .s_arvalid    (s_arvalid),
  .s_arready    (s_arready),
  .s_wvalid     (s_wvalid),
  .s_wready     (s_wready),
  .s_wlast      (s_wlast),
  .s_rvalid     (s_rvalid),
  .s_bvalid     (s_bvalid),
  .m_arvalid    (m_arvalid),
  .m_awvalid    (m_awvalid),
  .m_rvalid     (m_rvalid),
  .m_rready     (m_rready),
  .m_rlast      (m_rlast),
  .m_bvalid     (m_bvalid),
  .m_bready     (m_bready)
);
