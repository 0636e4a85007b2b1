// Behavioural models of the ASAP7 fakeram macros used by the RAM wrappers, for
// simulation of a build with BS_ASAP7_MACROS and of the synthesized netlist.

module fakeram7_256x32 (
    input  logic clk,
    input  logic ce_in,
    input  logic we_in,
    input  logic [7:0] addr_in,
    input  logic [31:0] wd_in,
    output logic [31:0] rd_out
);
  logic [31:0] mem[256];
  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end else if (ce_in) begin
      rd_out <= mem[addr_in];
    end
  end
endmodule

module fakeram_256x64 (
    input  logic clk,
    input  logic ce_in,
    input  logic we_in,
    input  logic [7:0] addr_in,
    input  logic [63:0] wd_in,
    output logic [63:0] rd_out
);
  logic [63:0] mem[256];
  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end else if (ce_in) begin
      rd_out <= mem[addr_in];
    end
  end
endmodule

module fakeram_256x128 (
    input  logic clk,
    input  logic ce_in,
    input  logic we_in,
    input  logic [7:0] addr_in,
    input  logic [127:0] wd_in,
    output logic [127:0] rd_out
);
  logic [127:0] mem[256];
  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end else if (ce_in) begin
      rd_out <= mem[addr_in];
    end
  end
endmodule

module fakeram7_2048x39 (
    input  logic clk,
    input  logic ce_in,
    input  logic we_in,
    input  logic [10:0] addr_in,
    input  logic [38:0] wd_in,
    output logic [38:0] rd_out
);
  logic [38:0] mem[2048];
  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end else if (ce_in) begin
      rd_out <= mem[addr_in];
    end
  end
endmodule

module fakeram7_64x28 (
    input  logic clk,
    input  logic ce_in,
    input  logic we_in,
    input  logic [5:0] addr_in,
    input  logic [27:0] wd_in,
    output logic [27:0] rd_out
);
  logic [27:0] mem[64];
  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end else if (ce_in) begin
      rd_out <= mem[addr_in];
    end
  end
endmodule

module fakeram_512x8 (
    input  logic clk,
    input  logic ce_in,
    input  logic we_in,
    input  logic [8:0] addr_in,
    input  logic [7:0] wd_in,
    output logic [7:0] rd_out
);
  logic [7:0] mem[512];
  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end else if (ce_in) begin
      rd_out <= mem[addr_in];
    end
  end
endmodule

module fakeregfile_128x64 (
    input  logic wclk,
    input  logic wen_in,
    input  logic [6:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in,
    input  logic rclk,
    input  logic ren_in,
    input  logic [6:0] raddr_in,
    output logic [63:0] rdata_out
);
  logic [63:0] mem[128];
  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end
  end
endmodule

module fakeregfile_64x64 (
    input  logic wclk,
    input  logic wen_in,
    input  logic [5:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in,
    input  logic rclk,
    input  logic ren_in,
    input  logic [5:0] raddr_in,
    output logic [63:0] rdata_out
);
  logic [63:0] mem[64];
  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end
  end
endmodule

module fakeregfile_32x46 (
    input  logic wclk,
    input  logic wen_in,
    input  logic [4:0] waddr_in,
    input  logic [45:0] wdata_in,
    input  logic [45:0] wmask_in,
    input  logic rclk,
    input  logic ren_in,
    input  logic [4:0] raddr_in,
    output logic [45:0] rdata_out
);
  logic [45:0] mem[32];
  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end
  end
endmodule
