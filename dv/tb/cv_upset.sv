module cv_upset
  import cv_pkg::*;
(
    input logic clk,
    input int unsigned lane_cycle_i,

    input logic core_awvalid_i,
    input logic [AXI_ID_W-1:0] core_awid_i,
    input logic [AXI_ADDR_W-1:0] core_awaddr_i,
    input logic [AXI_LEN_W-1:0] core_awlen_i,
    input logic core_wvalid_i,
    input logic [AXI_DATA_W-1:0] core_wdata_i,
    input logic [AXI_STRB_W-1:0] core_wstrb_i,
    input logic core_wlast_i,
    input logic core_arvalid_i,
    input logic [AXI_ID_W-1:0] core_arid_i,
    input logic [AXI_ADDR_W-1:0] core_araddr_i,
    input logic [AXI_LEN_W-1:0] core_arlen_i,
    input logic top_awready_i,
    input logic top_wready_i,
    input logic top_arready_i,

    output logic awvalid_o,
    output logic [AXI_ID_W-1:0] awid_o,
    output logic [AXI_ADDR_W-1:0] awaddr_o,
    output logic [AXI_LEN_W-1:0] awlen_o,
    output logic wvalid_o,
    output logic [AXI_DATA_W-1:0] wdata_o,
    output logic [AXI_STRB_W-1:0] wstrb_o,
    output logic wlast_o,
    output logic arvalid_o,
    output logic [AXI_ID_W-1:0] arid_o,
    output logic [AXI_ADDR_W-1:0] araddr_o,
    output logic [AXI_LEN_W-1:0] arlen_o,
    output logic core_awready_o,
    output logic core_wready_o,
    output logic core_arready_o
);

  // Upset kinds on one AXI channel of this lane
  localparam int unsigned UPSET_FLIP = 1;  // payload bits of one beat
  localparam int unsigned UPSET_DROP = 2;  // the beat never reaches the subsystem
  localparam int unsigned UPSET_READY = 3;  // the lane misses one READY
  localparam int unsigned UPSET_STUCK = 4;  // payload bits held from the trigger on

  // PASS-THROUGH
  // Forces act on these nets; the core keeps driving its own values underneath.
  assign awvalid_o = core_awvalid_i;
  assign awid_o = core_awid_i;
  assign awaddr_o = core_awaddr_i;
  assign awlen_o = core_awlen_i;
  assign wvalid_o = core_wvalid_i;
  assign wdata_o = core_wdata_i;
  assign wstrb_o = core_wstrb_i;
  assign wlast_o = core_wlast_i;
  assign arvalid_o = core_arvalid_i;
  assign arid_o = core_arid_i;
  assign araddr_o = core_araddr_i;
  assign arlen_o = core_arlen_i;
  assign core_awready_o = top_awready_i;
  assign core_wready_o = top_wready_i;
  assign core_arready_o = top_arready_i;

  // CLEAN BEATS
  // A beat is clean when its VALID rose in this cycle and READY is already high, so a change to
  // it breaks no AXI stability rule at the lane port.
  logic [2:0] valid_last;
  logic [2:0] taken_last;
  logic [2:0] clean;

  always @(negedge clk) begin
    clean[CHAN_AW] = core_awvalid_i && top_awready_i && (!valid_last[CHAN_AW] || taken_last[CHAN_AW]);
    clean[CHAN_W]  = core_wvalid_i && top_wready_i && (!valid_last[CHAN_W] || taken_last[CHAN_W]);
    clean[CHAN_AR] = core_arvalid_i && top_arready_i && (!valid_last[CHAN_AR] || taken_last[CHAN_AR]);
  end

  always @(posedge clk) begin
    valid_last <= {core_arvalid_i, core_wvalid_i, core_awvalid_i};
    taken_last <= {
      core_arvalid_i && top_arready_i, core_wvalid_i && top_wready_i, core_awvalid_i && top_awready_i
    };
  end

  // BEAT UPSETS
  int unsigned fired;
  int unsigned fired_cycle;
  logic [AXI_ADDR_W-1:0] fired_addr;

  initial begin
    fired = 0;
    fired_cycle = 0;
    fired_addr = '0;
    valid_last = '0;
    taken_last = '0;
    clean = '0;
  end

  // Waits for the first clean beat of the channel at or after lane-relative cycle start.
  task automatic beat_upset(input int unsigned kind, input channel_e channel,
                            input int unsigned start, input logic [AXI_DATA_W-1:0] mask);
    forever begin
      @(negedge clk);
      #0;
      if (lane_cycle_i >= start && clean[channel]) break;
    end
    fired++;
    fired_cycle = lane_cycle_i;
    case (channel)
      CHAN_AW: begin
        fired_addr = core_awaddr_i;
        case (kind)
          UPSET_FLIP, UPSET_STUCK: force awaddr_o = core_awaddr_i ^ mask[AXI_ADDR_W-1:0];
          UPSET_DROP: force awvalid_o = 1'b0;
          default: force core_awready_o = 1'b0;
        endcase
      end
      CHAN_W: begin
        fired_addr = '0;
        case (kind)
          UPSET_FLIP, UPSET_STUCK: force wdata_o = core_wdata_i ^ mask;
          UPSET_DROP: force wvalid_o = 1'b0;
          default: force core_wready_o = 1'b0;
        endcase
      end
      default: begin
        fired_addr = core_araddr_i;
        case (kind)
          UPSET_FLIP, UPSET_STUCK: force araddr_o = core_araddr_i ^ mask[AXI_ADDR_W-1:0];
          UPSET_DROP: force arvalid_o = 1'b0;
          default: force core_arready_o = 1'b0;
        endcase
      end
    endcase
    if (kind == UPSET_STUCK) return;
    @(negedge clk);
    release_all();
  endtask

  task automatic release_all();
    release awaddr_o;
    release awvalid_o;
    release core_awready_o;
    release wdata_o;
    release wvalid_o;
    release core_wready_o;
    release araddr_o;
    release arvalid_o;
    release core_arready_o;
  endtask

  // LANE STATE UPSETS
  // A transient upset deposits the flipped value, so the lane runs on from it. A held upset
  // forces the value until release_state().
  task automatic flip_pc(input int unsigned bit_index);
    @(negedge clk);
    u_core.pc = u_core.pc ^ (64'd1 << bit_index);
    fired++;
    fired_cycle = lane_cycle_i;
  endtask

  task automatic hold_pc(input logic [63:0] value);
    @(negedge clk);
    force u_core.pc = value;
    fired++;
    fired_cycle = lane_cycle_i;
  endtask

  task automatic flip_register(input int unsigned index, input int unsigned bit_index);
    @(negedge clk);
    u_core.regs[index] = u_core.regs[index] ^ (64'd1 << bit_index);
    fired++;
    fired_cycle = lane_cycle_i;
  endtask

  // Flips a bit of the first valid dirty L1 line at or after lane-relative cycle start and
  // holds it for cycles cycles (0 for a single flip).
  task automatic flip_l1(input int unsigned start, input int unsigned bit_index,
                         input int unsigned cycles);
    int index;
    logic stuck;
    index = -1;
    while (index < 0) begin
      @(negedge clk);
      if (lane_cycle_i >= start)
        for (int line = 0; line < u_core.L1_LINES; line++)
          if (index < 0 && u_core.l1_valid[line] && u_core.l1_dirty[line]) index = line;
    end
    u_core.l1_data[index][bit_index/AXI_DATA_W][bit_index%AXI_DATA_W] ^= 1'b1;
    stuck = u_core.l1_data[index][bit_index/AXI_DATA_W][bit_index%AXI_DATA_W];
    fired++;
    fired_cycle = lane_cycle_i;
    fired_addr = u_core.l1_tag[index];
    repeat (cycles) begin
      @(negedge clk);
      u_core.l1_data[index][bit_index/AXI_DATA_W][bit_index%AXI_DATA_W] = stuck;
    end
  endtask

  // Flips one bit of the valid dirty L1 line that holds addr, at the next negative edge. Nothing
  // fires when no such line is found, so fired_addr tells the caller.
  task automatic flip_l1_at(input logic [AXI_ADDR_W-1:0] addr, input int unsigned bit_index);
    @(negedge clk);
    for (int line = 0; line < u_core.L1_LINES; line++) begin
      if (u_core.l1_valid[line] && u_core.l1_dirty[line] && u_core.l1_tag[line] == addr) begin
        u_core.l1_data[line][bit_index/AXI_DATA_W][bit_index%AXI_DATA_W] ^= 1'b1;
        fired++;
        fired_cycle = lane_cycle_i;
        fired_addr = u_core.l1_tag[line];
      end
    end
  endtask

  task automatic release_state();
    release u_core.pc;
  endtask

endmodule
