# ============================================================================
# lq_formal_words.tcl : ties a unit's words to a harness bus
# ============================================================================
# Arguments: top module, harness bus, flattened array name, words, word width.
# Word N of the array drives bits N*width and up of the bus. Run it after
# flatten and memory_map, which leave one wire per word. Each command goes
# through the yosys command because Tcl has its own cd and rename.

lassign $argv top bus array count width

yosys cd $top
for {set word 0} {$word < $count} {incr word} {
    set low [expr {$word * $width}]
    set high [expr {$low + $width - 1}]
    yosys rename "${array}\[$word\]" "${array}_word_$word"
    yosys connect -set "${bus}\[$high:$low\]" "${array}_word_$word"
}
yosys cd ..
