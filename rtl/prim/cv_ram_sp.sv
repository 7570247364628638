// One-port RAM without write mask, one-cycle read latency.
module cv_ram_sp #(
    parameter  int unsigned DEPTH  = 256,
    parameter  int unsigned WIDTH  = 64,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              en_i,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] addr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    output logic [ WIDTH-1:0] rdata_o
);

`ifdef CV_ASAP7_MACROS

  // MACRO SHAPE
  typedef enum int unsigned {
    SHAPE_64X256,
    SHAPE_128X64,
    SHAPE_256X256,
    SHAPE_256X128,
    SHAPE_256X64,
    SHAPE_256X34,
    SHAPE_256X32,
    SHAPE_2048X39,
    SHAPE_NONE
  } shape_e;

  function automatic shape_e pick_shape();
    if (DEPTH <= 64 && WIDTH > 128) return SHAPE_64X256;
    if (DEPTH <= 256 && WIDTH > 128) return SHAPE_256X256;
    if (DEPTH <= 256 && WIDTH > 64) return SHAPE_256X128;
    if (DEPTH <= 128) return SHAPE_128X64;
    if (DEPTH <= 256 && WIDTH > 34) return SHAPE_256X64;
    if (DEPTH <= 256 && WIDTH > 32) return SHAPE_256X34;
    if (DEPTH <= 256) return SHAPE_256X32;
    if (DEPTH <= 2048) return SHAPE_2048X39;
    return SHAPE_NONE;
  endfunction

  function automatic int unsigned shape_width(shape_e shape);
    unique case (shape)
      SHAPE_64X256, SHAPE_256X256: return 256;
      SHAPE_256X128: return 128;
      SHAPE_128X64, SHAPE_256X64: return 64;
      SHAPE_256X34: return 34;
      SHAPE_256X32: return 32;
      default: return 39;
    endcase
  endfunction

  function automatic int unsigned shape_depth(shape_e shape);
    unique case (shape)
      SHAPE_64X256: return 64;
      SHAPE_128X64: return 128;
      SHAPE_2048X39: return 2048;
      default: return 256;
    endcase
  endfunction

  localparam shape_e SHAPE = pick_shape();
  localparam int unsigned TILE_W = shape_width(SHAPE);
  localparam int unsigned TILE_DEPTH = shape_depth(SHAPE);
  localparam int unsigned TILE_ADDR_W = $clog2(TILE_DEPTH);
  localparam int unsigned TILES = (WIDTH + TILE_W - 1) / TILE_W;
  localparam int unsigned PADDED_W = TILES * TILE_W;

  if (SHAPE == SHAPE_NONE) begin : g_no_shape
    $error("cv_ram_sp: no ASAP7 macro is deep enough for DEPTH %0d", DEPTH);
  end

  logic [PADDED_W-1:0] wide_wdata;
  logic [PADDED_W-1:0] wide_rdata;
  logic [TILE_ADDR_W-1:0] tile_addr;
  logic unused_pad;

  assign wide_wdata = PADDED_W'(wdata_i);
  assign tile_addr = TILE_ADDR_W'(addr_i);
  assign rdata_o = wide_rdata[WIDTH-1:0];
  assign unused_pad = ^wide_rdata;

  // MACRO TILES
  for (genvar tile = 0; tile < TILES; tile++) begin : g_tile
    logic [TILE_W-1:0] tile_wdata;
    logic [TILE_W-1:0] tile_rdata;

    assign tile_wdata = wide_wdata[tile*TILE_W+:TILE_W];
    assign wide_rdata[tile*TILE_W+:TILE_W] = tile_rdata;

    if (SHAPE == SHAPE_64X256) begin : g_64x256
      fakeram7_64x256 u_macro (
          .clk    (clk),
          .ce_in  (en_i),
          .we_in  (we_i),
          .addr_in(tile_addr),
          .wd_in  (tile_wdata),
          .rd_out (tile_rdata)
      );
    end else if (SHAPE == SHAPE_128X64) begin : g_128x64
      fakeram7_128x64 u_macro (
          .clk    (clk),
          .ce_in  (en_i),
          .we_in  (we_i),
          .addr_in(tile_addr),
          .wd_in  (tile_wdata),
          .rd_out (tile_rdata)
      );
    end else if (SHAPE == SHAPE_256X256) begin : g_256x256
      fakeram7_256x256 u_macro (
          .clk    (clk),
          .ce_in  (en_i),
          .we_in  (we_i),
          .addr_in(tile_addr),
          .wd_in  (tile_wdata),
          .rd_out (tile_rdata)
      );
    end else if (SHAPE == SHAPE_256X128) begin : g_256x128
      // The platform names its 256x128 and 256x64 macros without the 7.
      fakeram_256x128 u_macro (
          .clk    (clk),
          .ce_in  (en_i),
          .we_in  (we_i),
          .addr_in(tile_addr),
          .wd_in  (tile_wdata),
          .rd_out (tile_rdata)
      );
    end else if (SHAPE == SHAPE_256X64) begin : g_256x64
      fakeram_256x64 u_macro (
          .clk    (clk),
          .ce_in  (en_i),
          .we_in  (we_i),
          .addr_in(tile_addr),
          .wd_in  (tile_wdata),
          .rd_out (tile_rdata)
      );
    end else if (SHAPE == SHAPE_256X34) begin : g_256x34
      fakeram7_256x34 u_macro (
          .clk    (clk),
          .ce_in  (en_i),
          .we_in  (we_i),
          .addr_in(tile_addr),
          .wd_in  (tile_wdata),
          .rd_out (tile_rdata)
      );
    end else if (SHAPE == SHAPE_256X32) begin : g_256x32
      fakeram7_256x32 u_macro (
          .clk    (clk),
          .ce_in  (en_i),
          .we_in  (we_i),
          .addr_in(tile_addr),
          .wd_in  (tile_wdata),
          .rd_out (tile_rdata)
      );
    end else begin : g_2048x39
      fakeram7_2048x39 u_macro (
          .clk    (clk),
          .ce_in  (en_i),
          .we_in  (we_i),
          .addr_in(tile_addr),
          .wd_in  (tile_wdata),
          .rd_out (tile_rdata)
      );
    end
  end

`else

  // BEHAVIORAL MODEL
  // Contents start unknown, as the macros do after power-up. The output follows the macro model
  // too: a write cycle returns the old word, and a cycle without an access leaves it undefined.
  logic [WIDTH-1:0] mem[DEPTH];
  logic [WIDTH-1:0] rdata_q;

  always_ff @(posedge clk) begin
    if (en_i) begin
      if (we_i) begin
        mem[addr_i] <= wdata_i;
      end
      rdata_q <= mem[addr_i];
    end else begin
      rdata_q <= 'x;
    end
  end

  assign rdata_o = rdata_q;

`endif

endmodule
