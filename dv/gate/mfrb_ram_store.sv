// Storage array of a RAM wrapper in the gate netlist

module mfrb_ram_store #(
  parameter int unsigned DEPTH      = 2,
  parameter int unsigned WIDTH      = 1,
  parameter int unsigned ADDR_WIDTH = 1
) (
  input  logic                  clk,
  input  logic [     WIDTH-1:0] we,
  input  logic [ADDR_WIDTH-1:0] waddr,
  input  logic [     WIDTH-1:0] wdata,
  input  logic [ADDR_WIDTH-1:0] raddr,
  output logic [     WIDTH-1:0] rdata
);

  // The array has no initial value, so it reads X until written in Icarus
  // Verilog and random values in Verilator. The read is combinational and
  // the wrapper's own flops in the netlist register it.
  logic [WIDTH-1:0] mem[DEPTH];

  // Write the enabled bits
  always_ff @(posedge clk) begin
    if (|we) begin
      mem[waddr] <= (mem[waddr] & ~we) | (wdata & we);
    end
  end

  // Read
  assign rdata = mem[raddr];

endmodule
