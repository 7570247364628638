// Single release of one watched device write at the egress port, for Verilator and SymbiYosys.
module cv_egress_release_sva
  import cv_pkg::*;
#(
    localparam int unsigned UP_DEPTH   = MAX_OUTSTANDING,
    localparam int unsigned UP_PTR_W   = $clog2(UP_DEPTH),
    localparam int unsigned PORT_DEPTH = 2 * MAX_OUTSTANDING,
    localparam int unsigned PORT_PTR_W = $clog2(PORT_DEPTH)
) (
    input logic                      clk,
    input logic                      rst_por_ni,
    input logic                      rst_ni,
    input logic                      watch,            // watch the next device AW
    input logic    [  AXI_LEN_W-1:0] watch_beat,       // beat of it compared
    input logic                      device_aw_valid,
    input logic                      device_aw_ready,
    input axi_ax_t [      LANES-1:0] device_aw_copy,
    input logic                      device_aw_held,
    input logic                      device_w_valid,
    input logic                      device_w_ready,
    input axi_w_t  [      LANES-1:0] device_w_copy,
    input logic                      m_awvalid_o,
    input logic                      m_awready_i,
    input logic    [EGRESS_ID_W-1:0] m_awid_o,
    input logic    [ AXI_ADDR_W-1:0] m_awaddr_o,
    input logic    [  AXI_LEN_W-1:0] m_awlen_o,
    input logic    [ AXI_SIZE_W-1:0] m_awsize_o,
    input logic    [AXI_BURST_W-1:0] m_awburst_o,
    input logic                      m_awlock_o,
    input logic    [AXI_CACHE_W-1:0] m_awcache_o,
    input logic    [ AXI_PROT_W-1:0] m_awprot_o,
    input logic    [  AXI_QOS_W-1:0] m_awqos_o,
    input logic                      m_wvalid_o,
    input logic                      m_wready_i,
    input logic    [ AXI_DATA_W-1:0] m_wdata_o,
    input logic    [ AXI_STRB_W-1:0] m_wstrb_o,
    input logic                      m_wlast_o
);

  // Two models run beside the port. The upstream model lists the bursts whose device beats are
  // still owed, as the hold buffer and the router send them: in AW order, and never a beat of a
  // lane burst after a supervisor reset. The port model lists the bursts whose last beat has not
  // left the port. The watched write is marked in both, and its AW is found on the port by
  // counting the AWs ahead of it.

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
  } beat_t;

  axi_ax_t aw_voted;
  axi_w_t w_voted;
  axi_ax_t aw_port;

  logic aw_take;
  logic w_take;
  logic aw_out;
  logic w_out;
  logic cut;
  logic start;

  // AWs between the device side and the port
  logic [1:0] aw_open_q;

  // Upstream model
  logic [UP_DEPTH-1:0][AXI_LEN_W-1:0] up_len_q;
  logic [UP_DEPTH-1:0] up_watched_q;
  logic [UP_PTR_W-1:0] up_read_q;
  logic [UP_PTR_W-1:0] up_write_q;
  logic [UP_PTR_W:0] up_count_q;
  logic [AXI_LEN_W-1:0] up_beat_q;
  logic up_held_q;  // kind of every burst listed
  logic up_last;
  logic up_pop;
  logic up_has_watched;

  // Port model
  logic [PORT_DEPTH-1:0][AXI_LEN_W-1:0] port_len_q;
  logic [PORT_DEPTH-1:0] port_watched_q;
  logic [PORT_PTR_W-1:0] port_read_q;
  logic [PORT_PTR_W-1:0] port_write_q;
  logic [PORT_PTR_W:0] port_count_q;
  logic [AXI_LEN_W-1:0] port_beat_q;
  logic port_last;
  logic port_pop;

  // Watched write
  logic watching_q;
  axi_ax_t aw_q;
  logic held_q;
  logic [AXI_LEN_W-1:0] beat_sel_q;
  logic [1:0] aw_ahead_q;
  logic aw_sent_q;
  logic aw_shown_q;
  logic [1:0] aw_wait_q;  // AW-ready cycles since intake, its own excluded
  logic beat_taken_q;
  logic beat_cut_q;
  beat_t beat_q;
  logic beat_sent_q;
  logic [1:0] beat_wait_q;  // W-ready cycles since the beat was taken, its own excluded
  logic burst_done_q;

  logic own_aw_out;
  logic own_aw_shown;
  logic own_beat_taken;
  logic own_beat_out;
  logic own_burst_shown;
  logic own_burst_done;

  // VOTED INPUT
  assign aw_voted = (device_aw_copy[0] & device_aw_copy[1])
      | (device_aw_copy[0] & device_aw_copy[2]) | (device_aw_copy[1] & device_aw_copy[2]);
  assign w_voted = (device_w_copy[0] & device_w_copy[1]) | (device_w_copy[0] & device_w_copy[2])
      | (device_w_copy[1] & device_w_copy[2]);

  assign aw_port.id = m_awid_o[AXI_ID_W-1:0];
  assign aw_port.addr = m_awaddr_o;
  assign aw_port.len = m_awlen_o;
  assign aw_port.size = m_awsize_o;
  assign aw_port.burst = axi_burst_e'(m_awburst_o);
  assign aw_port.lock = m_awlock_o;
  assign aw_port.cache = m_awcache_o;
  assign aw_port.prot = m_awprot_o;
  assign aw_port.qos = m_awqos_o;

  assign aw_take = device_aw_valid && device_aw_ready;
  assign w_take = device_w_valid && device_w_ready;
  assign aw_out = m_awvalid_o && m_awready_i;
  assign w_out = m_wvalid_o && m_wready_i;
  assign start = !watching_q && watch && aw_take;

  // A supervisor reset ends every lane burst upstream, and the egress finishes them with null
  // strobes. Held bursts keep coming.
  assign cut = !rst_ni && !up_held_q && (up_count_q != '0);

  // AW COUNT
  always_ff @(posedge clk) begin
    if (!rst_por_ni) begin
      aw_open_q <= '0;
    end else begin
      aw_open_q <= aw_open_q + 2'(aw_take) - 2'(aw_out);
    end
  end

  // UPSTREAM MODEL
  assign up_last = (up_beat_q == up_len_q[up_read_q]);
  assign up_pop  = w_take && (up_count_q != '0) && up_last;

  always_comb begin
    up_has_watched = 1'b0;
    for (int unsigned entry = 0; entry < UP_DEPTH; entry++) begin
      if (entry < 32'(up_count_q) && up_watched_q[UP_PTR_W'(up_read_q+UP_PTR_W'(entry))]) begin
        up_has_watched = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_por_ni) begin
      up_len_q <= '0;
      up_watched_q <= '0;
      up_read_q <= '0;
      up_write_q <= '0;
      up_count_q <= '0;
      up_beat_q <= '0;
      up_held_q <= 1'b0;
    end else if (cut) begin
      up_read_q  <= up_write_q;
      up_count_q <= '0;
      up_beat_q  <= '0;
    end else begin
      if (aw_take) begin
        up_len_q[up_write_q] <= aw_voted.len;
        up_watched_q[up_write_q] <= start;
        up_write_q <= up_write_q + 1'b1;
        up_held_q <= device_aw_held;
      end
      if (w_take) begin
        up_beat_q <= up_last ? '0 : up_beat_q + 1'b1;
      end
      if (up_pop) begin
        up_read_q <= up_read_q + 1'b1;
      end
      up_count_q <= up_count_q + (UP_PTR_W + 1)'(aw_take) - (UP_PTR_W + 1)'(up_pop);
    end
  end

  // PORT MODEL
  assign port_last = (port_beat_q == port_len_q[port_read_q]);
  assign port_pop  = w_out && (port_count_q != '0) && port_last;

  always_ff @(posedge clk) begin
    if (!rst_por_ni) begin
      port_len_q <= '0;
      port_watched_q <= '0;
      port_read_q <= '0;
      port_write_q <= '0;
      port_count_q <= '0;
      port_beat_q <= '0;
    end else begin
      if (aw_take) begin
        port_len_q[port_write_q] <= aw_voted.len;
        port_watched_q[port_write_q] <= start;
        port_write_q <= port_write_q + 1'b1;
      end
      if (w_out) begin
        port_beat_q <= port_last ? '0 : port_beat_q + 1'b1;
      end
      if (port_pop) begin
        port_read_q <= port_read_q + 1'b1;
      end
      port_count_q <= port_count_q + (PORT_PTR_W + 1)'(aw_take) - (PORT_PTR_W + 1)'(port_pop);
    end
  end

  // WATCHED WRITE
  assign own_aw_shown = watching_q && !aw_sent_q && (aw_ahead_q == '0) && m_awvalid_o;
  assign own_aw_out = own_aw_shown && m_awready_i;
  assign own_beat_taken = watching_q && w_take && !cut && (up_count_q != '0)
      && up_watched_q[up_read_q] && (up_beat_q == beat_sel_q);
  assign own_burst_shown = watching_q && m_wvalid_o && (port_count_q != '0)
      && port_watched_q[port_read_q];
  assign own_beat_out = own_burst_shown && m_wready_i && (port_beat_q == beat_sel_q);
  assign own_burst_done = own_burst_shown && m_wready_i && port_last;

  always_ff @(posedge clk) begin
    if (!rst_por_ni) begin
      watching_q <= 1'b0;
      aw_q <= '0;
      held_q <= 1'b0;
      beat_sel_q <= '0;
      aw_ahead_q <= '0;
      aw_sent_q <= 1'b0;
      aw_shown_q <= 1'b0;
      aw_wait_q <= '0;
      beat_taken_q <= 1'b0;
      beat_cut_q <= 1'b0;
      beat_q <= '0;
      beat_sent_q <= 1'b0;
      beat_wait_q <= '0;
      burst_done_q <= 1'b0;
    end else if (start) begin
      watching_q <= 1'b1;
      aw_q <= aw_voted;
      held_q <= device_aw_held;
      beat_sel_q <= watch_beat;
      aw_ahead_q <= aw_open_q - 2'(aw_out);
      aw_sent_q <= 1'b0;
      aw_shown_q <= 1'b0;
      aw_wait_q <= '0;
      beat_taken_q <= 1'b0;
      beat_cut_q <= 1'b0;
      beat_q <= '0;
      beat_sent_q <= 1'b0;
      beat_wait_q <= '0;
      burst_done_q <= 1'b0;
    end else if (watching_q) begin
      // AW behind the older ones
      if (aw_out && aw_ahead_q != '0) begin
        aw_ahead_q <= aw_ahead_q - 1'b1;
      end
      if (own_aw_shown) begin
        aw_shown_q <= 1'b1;
      end
      if (own_aw_out) begin
        aw_sent_q <= 1'b1;
      end
      if (!aw_sent_q && !own_aw_out && m_awready_i && aw_wait_q != '1) begin
        aw_wait_q <= aw_wait_q + 1'b1;
      end

      // Compared beat, taken from the device or cut by a supervisor reset
      if (own_beat_taken) begin
        beat_taken_q <= 1'b1;
        beat_q.data  <= w_voted.data;
        beat_q.strb  <= w_voted.strb;
      end
      if (cut && up_has_watched && !beat_taken_q) begin
        beat_cut_q <= 1'b1;
      end
      if (own_beat_out) begin
        beat_sent_q <= 1'b1;
      end
      if (beat_taken_q && !beat_sent_q && !own_beat_out && m_wready_i && beat_wait_q != '1) begin
        beat_wait_q <= beat_wait_q + 1'b1;
      end

      // Done once its AW and its last beat have left
      if (own_burst_done) begin
        burst_done_q <= 1'b1;
      end
      if ((aw_sent_q || own_aw_out) && (burst_done_q || own_burst_done)) begin
        watching_q <= 1'b0;
      end
    end
  end

  // AW
  aw_in_flight :
  assert property (@(posedge clk) disable iff (!rst_por_ni)
      aw_open_q <= 2'd2 && !(aw_out && aw_open_q == '0) && !(aw_take && !rst_ni));

  watched_aw_intact :
  assert property (@(posedge clk) disable iff (!rst_por_ni)
      !own_aw_out || (aw_port == aw_q && m_awid_o[EGRESS_ID_W-1] == held_q));

  watched_aw_in_bound :
  assert property (@(posedge clk) disable iff (!rst_por_ni)
      !(watching_q && !aw_sent_q) || aw_wait_q <= 2'd1);

  // W
  port_w_owed :
  assert property (@(posedge clk) disable iff (!rst_por_ni)
      !w_out || (port_count_q != '0 && m_wlast_o == port_last));

  bursts_owed :
  assert property (@(posedge clk) disable iff (!rst_por_ni)
      port_count_q <= (PORT_PTR_W + 1)'(MAX_OUTSTANDING + 2)
      && up_count_q <= (UP_PTR_W + 1)'(UP_DEPTH));

  watched_w_intact :
  assert property (@(posedge clk) disable iff (!rst_por_ni)
      !own_beat_out || (beat_taken_q ? (m_wdata_o == beat_q.data && m_wstrb_o == beat_q.strb)
      : (beat_cut_q && !held_q && m_wdata_o == '0 && m_wstrb_o == '0)));

  watched_w_in_bound :
  assert property (@(posedge clk) disable iff (!rst_por_ni)
      !(watching_q && beat_taken_q && !beat_sent_q) || beat_wait_q <= 2'd1);

  // A held write never shows data ahead of its address, so a drain cannot strand it.
  watched_held_w_after_aw :
  assert property (@(posedge clk) disable iff (!rst_por_ni)
      !(own_burst_shown && held_q) || aw_sent_q || aw_shown_q || own_aw_shown);

  // UPSTREAM RULES
  // The formal harness builds its device side to these rules, and the benches check them.
`ifndef FORMAL
  upstream_w_after_aw :
  assert property (@(posedge clk) disable iff (!rst_por_ni)
      !w_take || (up_count_q != '0 && w_voted.last == up_last));

  upstream_one_kind :
  assert property (@(posedge clk) disable iff (!rst_por_ni)
      !(aw_take && up_count_q != '0) || device_aw_held == up_held_q);
`endif

endmodule

`ifndef FORMAL
bind cv_egress cv_egress_release_sva u_cv_egress_release_sva (
    .clk            (clk),
    .rst_por_ni     (rst_por_ni),
    .rst_ni         (rst_ni),
    .watch          (1'b1),
    .watch_beat     (AXI_LEN_W'(u_burst.state_q.write_ptr)),
    .device_aw_valid(device.aw_valid),
    .device_aw_ready(device.aw_ready),
    .device_aw_copy (device.aw_copy),
    .device_aw_held (device.aw_held),
    .device_w_valid (device.w_valid),
    .device_w_ready (device.w_ready),
    .device_w_copy  (device.w_copy),
    .m_awvalid_o    (m_awvalid_o),
    .m_awready_i    (m_awready_i),
    .m_awid_o       (m_awid_o),
    .m_awaddr_o     (m_awaddr_o),
    .m_awlen_o      (m_awlen_o),
    .m_awsize_o     (m_awsize_o),
    .m_awburst_o    (m_awburst_o),
    .m_awlock_o     (m_awlock_o),
    .m_awcache_o    (m_awcache_o),
    .m_awprot_o     (m_awprot_o),
    .m_awqos_o      (m_awqos_o),
    .m_wvalid_o     (m_wvalid_o),
    .m_wready_i     (m_wready_i),
    .m_wdata_o      (m_wdata_o),
    .m_wstrb_o      (m_wstrb_o),
    .m_wlast_o      (m_wlast_o)
);
`endif
