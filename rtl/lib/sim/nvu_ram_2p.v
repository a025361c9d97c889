// ============================================================================
// nvu_ram_2p.v : two-port RAM, behavioral model
// ============================================================================
module nvu_ram_2p #(
    parameter integer DEPTH = 128,
    parameter integer WIDTH = 48,
    parameter integer AW    = 7
) (
    input  wire             clk,
    input  wire             a_en,
    input  wire             a_we,
    input  wire [   AW-1:0] a_addr,
    input  wire [WIDTH-1:0] a_wdata,
    output reg  [WIDTH-1:0] a_rdata,
    input  wire             b_en,
    input  wire             b_we,
    input  wire [   AW-1:0] b_addr,
    input  wire [WIDTH-1:0] b_wdata,
    output reg  [WIDTH-1:0] b_rdata
);

  reg [WIDTH-1:0] mem[0:DEPTH-1];

  // Port A
  always @(posedge clk) begin
    if (a_en) begin
      if (a_we) begin
        mem[a_addr] <= a_wdata;
      end else begin
        a_rdata <= mem[a_addr];
      end
    end
  end

  // Port B
  always @(posedge clk) begin
    if (b_en) begin
      if (b_we) begin
        mem[b_addr] <= b_wdata;
      end else begin
        b_rdata <= mem[b_addr];
      end
    end
  end

endmodule
