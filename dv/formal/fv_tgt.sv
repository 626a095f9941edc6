// Target with a free request stream and an in-order slave

module fv_tgt
  import bk_pkg::*;
  import bk_axi_pkg::*;
#(
  parameter  int unsigned DATA_W     = 32,
  parameter  int unsigned FLIT_W     = 64,
  parameter  int unsigned ADDR_W     = 32,
  parameter  int unsigned ID_W       = 1,
  parameter  int unsigned TGT_SLOTS  = 2,
  parameter  int unsigned MAX_BEATS  = 2,
  localparam int unsigned EXT_ID_W   = EXT_ID_PREFIX_W + ID_W,
  localparam int unsigned HEAD_FLITS = req_header_flits(FLIT_W),
  localparam int unsigned ATTR_W     = $bits(req_attr_t),
  localparam int unsigned INDEX_W    = 5
) (
  input logic                   clk_i,
  input logic                   req_valid_i,
  input head_t                  req_head_i,
  input req_attr_t              req_attr_i,
  input logic      [FLIT_W-1:0] req_data_i,
  input logic                   m_awready_i,
  input logic                   m_wready_i,
  input logic                   m_arready_i,
  input logic                   m_rvalid_i,
  input logic      [DATA_W-1:0] m_rdata_i,
  input axi_resp_e              m_rresp_i,
  input logic                   m_bvalid_i,
  input axi_resp_e              m_bresp_i,
  input logic                   rsp_inj_tready_i,
  input logic                   tick_i,
  input logic                   paused_i
);

  logic                              started_q = 1'b0;
  logic                              rst_ni;

  // Request stream
  logic                              req_ready;
  logic                              req_take;
  logic                              req_last;
  logic      [          INDEX_W-1:0] index_q;
  logic                              req_offered_q;
  logic      [           FLIT_W-1:0] req_data_q;
  head_t                             head_q;
  req_attr_t                         attr_q;
  head_t                             head;
  req_attr_t                         attr;
  logic      [HEAD_FLITS*FLIT_W-1:0] header_bits;
  logic      [           FLIT_W-1:0] req_tdata;
  logic      [          INDEX_W-1:0] req_end;

  // Slave ports of the target
  logic                              m_awvalid;
  logic      [         EXT_ID_W-1:0] m_awid;
  logic      [        AXI_LEN_W-1:0] m_awlen;
  logic                              m_wvalid;
  logic                              m_wlast;
  logic                              m_bready;
  logic                              m_arvalid;
  logic      [         EXT_ID_W-1:0] m_arid;
  logic      [        AXI_LEN_W-1:0] m_arlen;
  logic                              m_rready;
  logic                              rsp_inj_tvalid;
  logic      [           FLIT_W-1:0] rsp_inj_tdata;
  logic                              rsp_inj_tlast;
  logic                              timeout;
  logic                              isolated_request;
  logic      [         EXT_ID_W-1:0] r_id;
  logic      [         EXT_ID_W-1:0] b_id;
  logic                              r_last;

  // Hold reset in the first cycle only
  always_ff @(posedge clk_i) started_q <= 1'b1;
  assign rst_ni      = started_q;

  // Offer one request packet at a time, the header chosen freely at its
  // first flit and held
  assign head        = (index_q == '0) ? req_head_i : head_q;
  assign attr        = (index_q == '0) ? req_attr_i : attr_q;
  assign header_bits = (HEAD_FLITS * FLIT_W)'({attr, head});
  always_comb begin
    req_tdata = req_data_i;
    for (int i = 0; i < HEAD_FLITS; i++) begin
      if (32'(index_q) == i) req_tdata = header_bits[i*FLIT_W+:FLIT_W];
    end
  end

  assign req_end = INDEX_W'(HEAD_FLITS - 1) + ((head_tag(
      head
  ).kind == KIND_WRITE) ? INDEX_W'(attr.beats) + INDEX_W'(1) : '0);
  assign req_last = index_q == req_end;
  assign req_take = req_valid_i && req_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      index_q       <= '0;
      req_offered_q <= 1'b0;
      req_data_q    <= '0;
      head_q        <= '0;
      attr_q        <= '0;
    end else begin
      req_offered_q <= req_valid_i && !req_ready;
      req_data_q    <= req_tdata;
      if (req_take) index_q <= req_last ? '0 : index_q + INDEX_W'(1);
      if (req_take && index_q == '0) begin
        head_q <= req_head_i;
        attr_q <= req_attr_i;
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      assume (!req_offered_q || (req_valid_i && req_tdata == req_data_q));
      assume (req_head_i.dst == '0 && req_head_i.len == LEN_W'(req_end + INDEX_W'(1)));
      assume (32'(req_attr_i.beats) < MAX_BEATS && 32'(req_attr_i.id) < (1 << ID_W));
      assume (req_attr_i.burst == BURST_INCR && 32'(req_attr_i.size) <= $clog2(DATA_W / 8));
      assume (!req_attr_i.lock && req_head_i.src.x < COORD_W'(2) && req_head_i.src.y == '0);
      assume ((req_attr_i.addr >> ADDR_W) == '0);
    end
  end

  bk_ni_tgt #(
    .DATA_W         (DATA_W),
    .FLIT_W         (FLIT_W),
    .ADDR_W         (ADDR_W),
    .ID_W           (ID_W),
    .TGT_SLOTS      (TGT_SLOTS),
    .TGT_READ_BLOCKS(2)
  ) u_tgt (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .coord_i           ('0),
    .req_ej_tvalid_i   (req_valid_i),
    .req_ej_tready_o   (req_ready),
    .req_ej_tdata_i    (req_tdata),
    .req_ej_tlast_i    (req_last),
    .m_awvalid_o       (m_awvalid),
    .m_awready_i       (m_awready_i),
    .m_awid_o          (m_awid),
    .m_awaddr_o        (),
    .m_awlen_o         (m_awlen),
    .m_awsize_o        (),
    .m_awburst_o       (),
    .m_awlock_o        (),
    .m_awcache_o       (),
    .m_awprot_o        (),
    .m_awqos_o         (),
    .m_awregion_o      (),
    .m_wvalid_o        (m_wvalid),
    .m_wready_i        (m_wready_i),
    .m_wdata_o         (),
    .m_wstrb_o         (),
    .m_wlast_o         (m_wlast),
    .m_bvalid_i        (m_bvalid_i),
    .m_bready_o        (m_bready),
    .m_bid_i           (b_id),
    .m_bresp_i         (m_bresp_i),
    .m_arvalid_o       (m_arvalid),
    .m_arready_i       (m_arready_i),
    .m_arid_o          (m_arid),
    .m_araddr_o        (),
    .m_arlen_o         (m_arlen),
    .m_arsize_o        (),
    .m_arburst_o       (),
    .m_arlock_o        (),
    .m_arcache_o       (),
    .m_arprot_o        (),
    .m_arqos_o         (),
    .m_arregion_o      (),
    .m_rvalid_i        (m_rvalid_i),
    .m_rready_o        (m_rready),
    .m_rid_i           (r_id),
    .m_rdata_i         (m_rdata_i),
    .m_rresp_i         (m_rresp_i),
    .m_rlast_i         (r_last),
    .rsp_inj_tvalid_o  (rsp_inj_tvalid),
    .rsp_inj_tready_i  (rsp_inj_tready_i),
    .rsp_inj_tdata_o   (rsp_inj_tdata),
    .rsp_inj_tlast_o   (rsp_inj_tlast),
    .rsp_err_valid_i   (1'b0),
    .rsp_err_ready_o   (),
    .rsp_err_data_i    ('0),
    .tick_i            (tick_i),
    .paused_i          (paused_i),
    .timeout_i         ('0),
    .isolated_i        (1'b0),
    .isolate_o         (),
    .isolate_cause_o   (),
    .timeout_o         (timeout),
    .late_drop_o       (),
    .isolated_request_o(isolated_request),
    .refusal_o         (),
    .idle_o            ()
  );

  fv_tgt_check #(
    .FLIT_W (FLIT_W),
    .COUNT_W(3)
  ) u_check (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .m_arvalid_o       (m_arvalid),
    .m_arready_i       (m_arready_i),
    .m_rvalid_i        (m_rvalid_i),
    .m_rready_o        (m_rready),
    .m_rlast_i         (r_last),
    .m_bvalid_i        (m_bvalid_i),
    .m_bready_o        (m_bready),
    .rsp_inj_tvalid_o  (rsp_inj_tvalid),
    .rsp_inj_tready_i  (rsp_inj_tready_i),
    .rsp_inj_tdata_o   (rsp_inj_tdata),
    .rsp_inj_tlast_o   (rsp_inj_tlast),
    .timeout_o         (timeout),
    .isolated_request_o(isolated_request)
  );

  // Slave that answers reads and writes in issue order
  localparam int unsigned QUEUE = 4;
  localparam int unsigned QUEUE_W = 2;

  logic      [    QUEUE-1:0][ EXT_ID_W-1:0] ar_id_q;
  logic      [    QUEUE-1:0][AXI_LEN_W-1:0] ar_len_q;
  logic      [  QUEUE_W-1:0]                ar_head_q;
  logic      [    QUEUE_W:0]                ar_count_q;
  logic      [AXI_LEN_W-1:0]                beat_q;
  logic      [    QUEUE-1:0][ EXT_ID_W-1:0] aw_id_q;
  logic      [  QUEUE_W-1:0]                aw_head_q;
  logic      [    QUEUE_W:0]                aw_count_q;
  logic      [    QUEUE_W:0]                w_done_q;
  logic                                     r_offered_q;
  logic      [   DATA_W-1:0]                r_data_q;
  axi_resp_e                                r_resp_q;
  logic                                     b_offered_q;
  axi_resp_e                                b_resp_q;
  logic                                     ar_take;
  logic                                     r_take;
  logic                                     r_end;
  logic                                     aw_take;
  logic                                     w_end;
  logic                                     b_take;

  assign ar_take = m_arvalid && m_arready_i;
  assign r_take  = m_rvalid_i && m_rready;
  assign r_id    = ar_id_q[ar_head_q];
  assign r_last  = beat_q == ar_len_q[ar_head_q];
  assign r_end   = r_take && r_last;
  assign aw_take = m_awvalid && m_awready_i;
  assign w_end   = m_wvalid && m_wready_i && m_wlast;
  assign b_id    = aw_id_q[aw_head_q];
  assign b_take  = m_bvalid_i && m_bready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_head_q   <= '0;
      ar_count_q  <= '0;
      beat_q      <= '0;
      aw_head_q   <= '0;
      aw_count_q  <= '0;
      w_done_q    <= '0;
      r_offered_q <= 1'b0;
      r_data_q    <= '0;
      r_resp_q    <= RESP_OKAY;
      b_offered_q <= 1'b0;
      b_resp_q    <= RESP_OKAY;
    end else begin
      if (r_take) beat_q <= r_last ? '0 : beat_q + AXI_LEN_W'(1);
      if (r_end) ar_head_q <= ar_head_q + QUEUE_W'(1);
      ar_count_q <= ar_count_q + (QUEUE_W + 1)'(ar_take) - (QUEUE_W + 1)'(r_end);
      if (b_take) aw_head_q <= aw_head_q + QUEUE_W'(1);
      aw_count_q  <= aw_count_q + (QUEUE_W + 1)'(aw_take) - (QUEUE_W + 1)'(b_take);
      w_done_q    <= w_done_q + (QUEUE_W + 1)'(w_end) - (QUEUE_W + 1)'(b_take);
      r_offered_q <= m_rvalid_i && !m_rready;
      r_data_q    <= m_rdata_i;
      r_resp_q    <= m_rresp_i;
      b_offered_q <= m_bvalid_i && !m_bready;
      b_resp_q    <= m_bresp_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ar_take) begin
      ar_id_q[ar_head_q+QUEUE_W'(ar_count_q)]  <= m_arid;
      ar_len_q[ar_head_q+QUEUE_W'(ar_count_q)] <= m_arlen;
    end
    if (aw_take) aw_id_q[aw_head_q+QUEUE_W'(aw_count_q)] <= m_awid;
  end

  // Answer only issued requests, a write after its last W beat, and hold an
  // offered beat
  always_comb begin
    if (rst_ni) begin
      assume (!m_arready_i || 32'(ar_count_q) < QUEUE);
      assume (!m_awready_i || 32'(aw_count_q) < QUEUE);
      assume (!m_rvalid_i || ar_count_q != '0);
      assume (!m_bvalid_i || (aw_count_q != '0 && w_done_q != '0));
      assume (!r_offered_q || (m_rvalid_i && m_rdata_i == r_data_q && m_rresp_i == r_resp_q));
      assume (!b_offered_q || (m_bvalid_i && m_bresp_i == b_resp_q));
    end else begin
      assume (!m_rvalid_i && !m_bvalid_i && !req_valid_i);
    end
  end

endmodule
