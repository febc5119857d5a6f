(* blackbox *)
module fakeram7_256x256 (
    output logic [255:0] rd_out,
    input  logic [7:0] addr_in,
    input  logic we_in,
    input  logic [255:0] wd_in,
    input  logic clk,
    input  logic ce_in
);
endmodule

(* blackbox *)
module fakeram_256x128 (
    output logic [127:0] rd_out,
    input  logic [7:0] addr_in,
    input  logic we_in,
    input  logic [127:0] wd_in,
    input  logic clk,
    input  logic ce_in
);
endmodule

(* blackbox *)
module fakeram_256x64 (
    output logic [63:0] rd_out,
    input  logic [7:0] addr_in,
    input  logic we_in,
    input  logic [63:0] wd_in,
    input  logic clk,
    input  logic ce_in
);
endmodule

(* blackbox *)
module fakeram7_256x34 (
    output logic [33:0] rd_out,
    input  logic [7:0] addr_in,
    input  logic we_in,
    input  logic [33:0] wd_in,
    input  logic clk,
    input  logic ce_in
);
endmodule

(* blackbox *)
module fakeram7_256x32 (
    output logic [31:0] rd_out,
    input  logic [7:0] addr_in,
    input  logic we_in,
    input  logic [31:0] wd_in,
    input  logic clk,
    input  logic ce_in
);
endmodule

(* blackbox *)
module fakeram7_128x64 (
    output logic [63:0] rd_out,
    input  logic [6:0] addr_in,
    input  logic we_in,
    input  logic [63:0] wd_in,
    input  logic clk,
    input  logic ce_in
);
endmodule

(* blackbox *)
module fakeram7_64x256 (
    output logic [255:0] rd_out,
    input  logic [5:0] addr_in,
    input  logic we_in,
    input  logic [255:0] wd_in,
    input  logic clk,
    input  logic ce_in
);
endmodule

(* blackbox *)
module fakeram7_64x28 (
    output logic [27:0] rd_out,
    input  logic [5:0] addr_in,
    input  logic we_in,
    input  logic [27:0] wd_in,
    input  logic clk,
    input  logic ce_in
);
endmodule

(* blackbox *)
module fakeram_32x46 (
    output logic [45:0] rd_out,
    input  logic [4:0] addr_in,
    input  logic we_in,
    input  logic [45:0] wd_in,
    input  logic clk,
    input  logic ce_in
);
endmodule

(* blackbox *)
module fakeregfile_32x46 (
    output logic [45:0] rdata_out,
    input  logic [4:0] raddr_in,
    input  logic ren_in,
    input  logic [45:0] wdata_in,
    input  logic [4:0] waddr_in,
    input  logic wen_in,
    input  logic [45:0] wmask_in,
    input  logic rclk,
    input  logic wclk
);
endmodule
