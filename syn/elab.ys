# Structural checks of the whole design, after read_slang of one build
hierarchy -check -top otf_top
proc
flatten
opt_clean
# Latches of any kind are unintended in this design
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
# Undriven nets, multiple drivers and combinational loops
check -assert
