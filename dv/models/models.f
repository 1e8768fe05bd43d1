fakeram7_2048x39.sv
fakeram7_256x256.sv
fakeram7_256x32.sv
fakeregfile_64x64.v
sk_sram_backdoor.sv
