// simulation models of the platform fakeram and fakeregfile macros
// They are kept under dv with the testbench because nothing synthesizes them. Synthesis and
// layout take the macros from the platform's Liberty and LEF views.
dv/models/asap7/fakeregfile_model.sv
dv/models/asap7/fakeregfile_32x46.sv
dv/models/asap7/fakeregfile_64x64.sv
dv/models/asap7/fakeregfile_128x64.sv
dv/models/asap7/fakeram7_64x21.sv
dv/models/asap7/fakeram7_64x25.sv
dv/models/asap7/fakeram7_64x28.sv
dv/models/asap7/fakeram7_64x256.sv
dv/models/asap7/fakeram7_128x64.sv
dv/models/asap7/fakeram7_256x32.sv
dv/models/asap7/fakeram7_256x34.sv
dv/models/asap7/fakeram7_256x256.sv
dv/models/asap7/fakeram7_2048x39.sv
