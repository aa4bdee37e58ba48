# Elaboration checks

# elaborate and lower processes
yosys read_slang --keep-hierarchy --top oui_rx -f $::env(ELAB_FLIST)
yosys hierarchy -check -top oui_rx
yosys proc
yosys opt_clean

# reject latches, loops, undriven and multiply driven nets
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr
yosys check -assert

# hand arrays to the size check
yosys memory_collect
yosys write_json $::env(ELAB_JSON)
