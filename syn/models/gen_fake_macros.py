#!/usr/bin/env python3
"""Write sw_fake_macros.v, behavioural models of the ASAP7 fake memory macros."""
import math
import pathlib

SINGLE_PORT = [('fakeram7_2048x39', 2048, 39), ('fakeram7_256x256', 256, 256),
               ('fakeram_256x128', 256, 128), ('fakeram_256x64', 256, 64),
               ('fakeram7_128x64', 128, 64), ('fakeram7_64x256', 64, 256),
               ('fakeram7_64x28', 64, 28), ('fakeram_32x46', 32, 46)]
REGISTER_FILE = [('fakeregfile_128x64', 128, 64), ('fakeregfile_64x64', 64, 64),
                 ('fakeregfile_32x46', 32, 46)]


def single_port(name, depth, width):
    address = int(math.log2(depth))
    return f'''module {name} (
    input  wire          clk,
    input  wire          ce_in,
    input  wire          we_in,
    input  wire [{address-1}:0]  addr_in,
    input  wire [{width-1}:0] wd_in,
    output reg  [{width-1}:0] rd_out
);
  reg [{width-1}:0] memory[0:{depth-1}];
  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) memory[addr_in] <= wd_in;
      else rd_out <= memory[addr_in];
    end
  end
endmodule
'''


def register_file(name, depth, width):
    address = int(math.log2(depth))
    return f'''module {name} (
    input  wire          rclk,
    input  wire          wclk,
    input  wire          ren_in,
    input  wire [{address-1}:0]  raddr_in,
    output reg  [{width-1}:0] rdata_out,
    input  wire          wen_in,
    input  wire [{address-1}:0]  waddr_in,
    input  wire [{width-1}:0] wdata_in,
    input  wire [{width-1}:0] wmask_in
);
  reg [{width-1}:0] memory[0:{depth-1}];
  always @(posedge rclk) begin
    if (ren_in) rdata_out <= memory[raddr_in];
  end
  always @(posedge wclk) begin
    if (wen_in) memory[waddr_in] <= (memory[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
  end
endmodule
'''


def main():
    parts = ['// Behavioural models of the ASAP7 fake memory macros for simulation of macro-mapped '
             'netlists\n// Written by gen_fake_macros.py\n']
    parts += [single_port(*macro) for macro in SINGLE_PORT]
    parts += [register_file(*macro) for macro in REGISTER_FILE]
    pathlib.Path(__file__).with_name('sw_fake_macros.v').write_text('\n'.join(parts))


if __name__ == '__main__':
    main()
