[gold]
read_verilog -I. -DREASON_ONLY gold.v wrap.v
prep -flatten -top rules_wrap
rename -hide w:* i:* o:* %u %d

[gate]
read_verilog -I. -DREASON_ONLY gate.v wrap.v
prep -flatten -top rules_wrap
rename -hide w:* i:* o:* %u %d

[strategy sat]
use sat
depth 1
