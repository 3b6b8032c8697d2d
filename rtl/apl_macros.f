macros/fakeram7_128x64.sv
macros/fakeram7_2048x39.sv
macros/fakeram7_256x256.sv
macros/fakeram7_256x32.sv
macros/fakeram7_256x34.sv
macros/fakeram7_64x21.sv
macros/fakeram7_64x25.sv
macros/fakeram7_64x256.sv
macros/fakeram7_64x28.sv
macros/fakeregfile_128x64.sv
macros/fakeregfile_32x46.sv
macros/fakeregfile_64x64.sv
