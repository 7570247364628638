// Simulation model of the ASAP7 fakeram7_2048x39 macro for gate-level runs.
module fakeram7_2048x39 (
    input                  clk,
    input                  ce_in,
    input                  we_in,
    input      [10:0] addr_in,
    input      [38:0] wd_in,
    output reg [38:0] rd_out
);

  reg [38:0] mem[0:2047];
  integer row;

  // A write returns the old word and a cycle without an access leaves the output unknown, as the
  // RAM wrapper's behavioral model does. An unknown enable, write or address spoils every row it
  // may have written, and contents start unknown.
  always @(posedge clk) begin
    if (ce_in === 1'b1) begin
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= {39{1'bx}};
    end
    if (ce_in !== 1'b0 && we_in !== 1'b0) begin
      if (ce_in === 1'b1 && we_in === 1'b1 && ^addr_in !== 1'bx) begin
        mem[addr_in] <= wd_in;
      end else begin
        for (row = 0; row < 2048; row = row + 1) begin
          mem[row] <= {39{1'bx}};
        end
      end
    end
  end

endmodule
