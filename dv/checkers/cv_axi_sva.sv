// AXI4 protocol checker for one port, seen from the wire.
module cv_axi_sva #(
    parameter int unsigned ID_W = 4,
    parameter int unsigned ADDR_W = 48,
    parameter int unsigned DATA_W = 128
) (
    input logic clk,
    input logic rst_ni,
    input logic clear_i,  // drop all bookkeeping, e.g. while the lane behind the port is reset
    input logic stray_b_i,  // the B on the port is a deliberate stray
    input logic awvalid,
    input logic awready,
    input logic [ID_W-1:0] awid,
    input logic [ADDR_W-1:0] awaddr,
    input logic [7:0] awlen,
    input logic [2:0] awsize,
    input logic [1:0] awburst,
    input logic awlock,
    input logic [3:0] awcache,
    input logic [2:0] awprot,
    input logic [3:0] awqos,
    input logic wvalid,
    input logic wready,
    input logic [DATA_W-1:0] wdata,
    input logic [DATA_W/8-1:0] wstrb,
    input logic wlast,
    input logic bvalid,
    input logic bready,
    input logic [ID_W-1:0] bid,
    input logic [1:0] bresp,
    input logic arvalid,
    input logic arready,
    input logic [ID_W-1:0] arid,
    input logic [ADDR_W-1:0] araddr,
    input logic [7:0] arlen,
    input logic [2:0] arsize,
    input logic [1:0] arburst,
    input logic arlock,
    input logic [3:0] arcache,
    input logic [2:0] arprot,
    input logic [3:0] arqos,
    input logic rvalid,
    input logic rready,
    input logic [ID_W-1:0] rid,
    input logic [DATA_W-1:0] rdata,
    input logic [1:0] rresp,
    input logic rlast
);

  localparam int unsigned IDS = 1 << ID_W;
  localparam int unsigned MAX_SIZE = $clog2(DATA_W / 8);
  localparam logic [1:0] WRAP = 2'd2;

  // HANDSHAKE STABILITY
  property p_stable(logic valid, logic ready, logic [1023:0] payload);
    @(posedge clk) disable iff (!rst_ni || clear_i)
    valid && !ready |=> valid && $stable(payload);
  endproperty

  a_aw_stable :
  assert property (p_stable(
      awvalid, awready, 1024'({awid, awaddr, awlen, awsize, awburst, awlock, awcache, awprot, awqos})
  ))
  else $error("AXI: AW dropped or changed before AWREADY");
  a_w_stable :
  assert property (p_stable(wvalid, wready, 1024'({wdata, wstrb, wlast})))
  else $error("AXI: W dropped or changed before WREADY");
  a_ar_stable :
  assert property (p_stable(
      arvalid, arready, 1024'({arid, araddr, arlen, arsize, arburst, arlock, arcache, arprot, arqos})
  ))
  else $error("AXI: AR dropped or changed before ARREADY");
  a_b_stable :
  assert property (p_stable(bvalid, bready, 1024'({bid, bresp})))
  else $error("AXI: B dropped or changed before BREADY");
  a_r_stable :
  assert property (p_stable(rvalid, rready, 1024'({rid, rdata, rresp, rlast})))
  else $error("AXI: R dropped or changed before RREADY");

  // ADDRESS RULES
  function automatic logic crosses_4k(logic [ADDR_W-1:0] addr, logic [7:0] len, logic [2:0] size,
                                      logic [1:0] burst);
    /* verilator lint_off UNUSEDSIGNAL */
    logic [ADDR_W:0] last;  // only the page bits are compared
    /* verilator lint_on UNUSEDSIGNAL */
    if (burst != 2'd1) return 1'b0;
    last = {1'b0, addr & ~((ADDR_W'(1) << size) - 1)} + ((ADDR_W + 1)'(len) << size) + ((ADDR_W + 1)'(1) << size) - 1;
    return last[ADDR_W:12] != {1'b0, addr[ADDR_W-1:12]};
  endfunction

  function automatic logic wrap_ok(logic [ADDR_W-1:0] addr, logic [7:0] len, logic [2:0] size,
                                   logic [1:0] burst);
    if (burst != WRAP) return 1'b1;
    if (!(len == 8'd1 || len == 8'd3 || len == 8'd7 || len == 8'd15)) return 1'b0;
    return (addr & ((ADDR_W'(1) << size) - 1)) == '0;
  endfunction

  a_aw_4k :
  assert property (@(posedge clk) disable iff (!rst_ni || clear_i)
                   awvalid |-> !crosses_4k(awaddr, awlen, awsize, awburst))
  else $error("AXI: AW burst crosses 4 KiB at 0x%0h", awaddr);
  a_ar_4k :
  assert property (@(posedge clk) disable iff (!rst_ni || clear_i)
                   arvalid |-> !crosses_4k(araddr, arlen, arsize, arburst))
  else $error("AXI: AR burst crosses 4 KiB at 0x%0h", araddr);
  a_aw_wrap :
  assert property (@(posedge clk) disable iff (!rst_ni || clear_i)
                   awvalid |-> wrap_ok(awaddr, awlen, awsize, awburst))
  else $error("AXI: AW WRAP length or alignment");
  a_ar_wrap :
  assert property (@(posedge clk) disable iff (!rst_ni || clear_i)
                   arvalid |-> wrap_ok(araddr, arlen, arsize, arburst))
  else $error("AXI: AR WRAP length or alignment");
  a_aw_legal :
  assert property (@(posedge clk) disable iff (!rst_ni || clear_i)
                   awvalid |-> awburst != 2'd3 && awsize <= 3'(MAX_SIZE))
  else $error("AXI: AW reserved burst or size above the bus");
  a_ar_legal :
  assert property (@(posedge clk) disable iff (!rst_ni || clear_i)
                   arvalid |-> arburst != 2'd3 && arsize <= 3'(MAX_SIZE))
  else $error("AXI: AR reserved burst or size above the bus");

  // BURST BOOKKEEPING
  // W may lead its AW, so both sides are queued and compared when both are known.
  logic [7:0] aw_len_q[$];
  int unsigned w_len_q[$];
  int unsigned w_beats;
  int unsigned writes_open[IDS];
  logic [7:0] ar_len_q[IDS][$];
  int unsigned r_beats[IDS];

  // Bookkeeping is procedural, so blocking assignments are used on purpose.
  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    if (!rst_ni || clear_i) begin
      aw_len_q.delete();
      w_len_q.delete();
      w_beats = 0;
      for (int id = 0; id < IDS; id++) begin
        writes_open[id] = 0;
        ar_len_q[id].delete();
        r_beats[id] = 0;
      end
    end else begin
      if (awvalid && awready) begin
        aw_len_q.push_back(awlen);
        writes_open[awid]++;
      end
      if (wvalid && wready) begin
        w_beats++;
        if (wlast) begin
          w_len_q.push_back(w_beats);
          w_beats = 0;
        end
      end
      while (aw_len_q.size() > 0 && w_len_q.size() > 0) begin
        int unsigned beats;
        beats = w_len_q.pop_front();
        a_wlast :
        assert (beats == int'(aw_len_q[0]) + 1)
        else $error("AXI: WLAST after %0d beats, AWLEN %0d", beats, aw_len_q[0]);
        void'(aw_len_q.pop_front());
      end
      if (aw_len_q.size() == 0 && w_len_q.size() == 0) begin
        a_wlast_early :
        assert (w_beats <= 256)
        else $error("AXI: W burst longer than 256 beats");
      end
      if (bvalid && bready && !stray_b_i) begin
        a_b_open :
        assert (writes_open[bid] > 0)
        else $error("AXI: B for ID %0d with no open write", bid);
        if (writes_open[bid] > 0) writes_open[bid]--;
      end
      if (arvalid && arready) begin
        ar_len_q[arid].push_back(arlen);
      end
      if (rvalid && rready) begin
        a_r_open :
        assert (ar_len_q[rid].size() > 0)
        else $error("AXI: R for ID %0d with no open read", rid);
        if (ar_len_q[rid].size() > 0) begin
          r_beats[rid]++;
          a_rlast :
          assert (rlast == (r_beats[rid] == int'(ar_len_q[rid][0]) + 1))
          else $error("AXI: RLAST on beat %0d of ARLEN %0d, ID %0d", r_beats[rid], ar_len_q[rid][0], rid);
          if (rlast || r_beats[rid] == int'(ar_len_q[rid][0]) + 1) begin
            void'(ar_len_q[rid].pop_front());
            r_beats[rid] = 0;
          end
        end
      end
    end
  end
  /* verilator lint_on BLKSEQ */

endmodule
