dv/tb/tb_pkg.sv
dv/tb/tb_chip.sv
dv/tb/tb_two_chips.sv
