[tasks]
tag_once

[options]
mode bmc
depth 28
timeout 1200

[engines]
abc bmc3

[script]
tag_once: read_slang -DDORL_FORMAL -DCHECK_TAG_ONCE -I rtl/lib -f rtl/ring.f dorl_formal_pkg.sv dorl_tagpipe_formal.sv --top dorl_tagpipe_formal
prep -top dorl_tagpipe_formal
memory_map
opt -fast

[files]
dorl_formal_pkg.sv
dorl_tagpipe_formal.sv
rtl ../../rtl
