// ============================================================================
// nvu_ram_1p.v : single-port RAM, behavioral model
// ============================================================================
module nvu_ram_1p #(
    parameter integer DEPTH = 256,
    parameter integer WIDTH = 32,
    parameter integer AW    = 8
) (
    input  wire             clk,
    input  wire             ram_en,
    input  wire             ram_we,
    input  wire [   AW-1:0] ram_addr,
    input  wire [WIDTH-1:0] ram_wdata,
    output reg  [WIDTH-1:0] ram_rdata
);

  reg [WIDTH-1:0] mem[0:DEPTH-1];

  // Read data follows the address by one cycle and holds until the next read
  always @(posedge clk) begin
    if (ram_en) begin
      if (ram_we) begin
        mem[ram_addr] <= ram_wdata;
      end else begin
        ram_rdata <= mem[ram_addr];
      end
    end
  end

endmodule
