# M29 equivalence, RAM address split

# The mutant differs only in the 8-port build, whose 123-bit records and
# 64-entry FIFOs give one macro row with a full 6-bit address.
[gold]
read_verilog -sv ../base/rtl/common/mto_ram_1r1w.v
read_verilog -lib dv/models/fakeregfile_64x64.v
chparam -set WIDTH 123 -set DEPTH 64 mto_ram_1r1w
prep -top mto_ram_1r1w

[gate]
read_verilog -sv rtl/common/mto_ram_1r1w.v
read_verilog -lib dv/models/fakeregfile_64x64.v
chparam -set WIDTH 123 -set DEPTH 64 mto_ram_1r1w
prep -top mto_ram_1r1w

[strategy sat]
use sat
depth 5
