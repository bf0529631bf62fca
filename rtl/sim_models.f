rtl/sim_models/fakeregfile_128x64.sv
