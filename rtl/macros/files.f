fakeram_256x64.sv
fakeram7_64x256.sv
