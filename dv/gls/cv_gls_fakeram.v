// Behavioral one-port RAM behind the ASAP7 fakeram macro models of gate-level runs.
module cv_gls_fakeram #(
    parameter DEPTH  = 64,
    parameter ADDR_W = 6,
    parameter DATA_W = 256
) (
    input                   clk,
    input                   ce_in,
    input                   we_in,
    input      [ADDR_W-1:0] addr_in,
    input      [DATA_W-1:0] wd_in,
    output reg [DATA_W-1:0] rd_out
);

  reg [DATA_W-1:0] mem[0:DEPTH-1];
  integer row;

  // A write returns the old word and a cycle without an access leaves the output unknown, as the
  // RAM wrapper's behavioral model does. An unknown enable, write or address spoils every row it
  // may have written, and contents start unknown.
  always @(posedge clk) begin
    if (ce_in === 1'b1) begin
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= {DATA_W{1'bx}};
    end
    if (ce_in !== 1'b0 && we_in !== 1'b0) begin
      if (ce_in === 1'b1 && we_in === 1'b1 && ^addr_in !== 1'bx) begin
        mem[addr_in] <= wd_in;
      end else begin
        for (row = 0; row < DEPTH; row = row + 1) begin
          mem[row] <= {DATA_W{1'bx}};
        end
      end
    end
  end

endmodule
