# the wide-macro branch without the narrow macro: 256 rows, at most 256 stored bits
[gold]
read_verilog -sv @MACROS@ @GOLD@
chparam -set ROWS 256 -set WIDTH 147 sk_sram_1p
prep -top sk_sram_1p

[gate]
read_verilog -sv @MACROS@ @GATE@
chparam -set ROWS 256 -set WIDTH 147 sk_sram_1p
prep -top sk_sram_1p

[strategy simple]
use sat
depth 2
