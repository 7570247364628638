// Testbench access to one behavioral RAM, bound into every cv_ram_sp.
module cv_sram_ram_probe #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 64
) (
    input logic clk,
    input logic en_i,
    input logic we_i
);
  import cv_sram_tb_pkg::*;

  int id;

  initial begin
    id = register_probe(WIDTH);
  end

  // ENABLE COUNTS
  always @(posedge clk) begin
    if (en_i) begin
      probe_enables[id]++;
      if (we_i) begin
        probe_writes[id]++;
        probe_write_time[id] = $time;
      end
    end
  end

  // Requests are served on the falling edge so that no RAM access of the same cycle is lost.
  always @(negedge clk) begin
    if (probe_op != PROBE_IDLE && probe_target == id) begin
      case (probe_op)
        PROBE_PEEK: begin
          probe_data = '0;
          probe_data[WIDTH-1:0] = cv_ram_sp.mem[probe_addr];
        end
        PROBE_POKE: cv_ram_sp.mem[probe_addr] = probe_data[WIDTH-1:0];
        PROBE_FLIP: cv_ram_sp.mem[probe_addr][probe_bit] = ~cv_ram_sp.mem[probe_addr][probe_bit];
        PROBE_FLIP_EVERY_ADDR: begin
          for (int a = 0; a < DEPTH; a++) begin
            cv_ram_sp.mem[a][probe_bit] = ~cv_ram_sp.mem[a][probe_bit];
          end
        end
        PROBE_COUNT_NONZERO: begin
          probe_result = 0;
          for (int a = 0; a < DEPTH; a++) begin
            if (cv_ram_sp.mem[a] != '0) begin
              probe_result++;
            end
          end
        end
        default: ;
      endcase
      probe_op = PROBE_IDLE;
    end
  end

endmodule
