# The frontend puts the keep attribute of a register on its wire, where it does not stop equal
# flip-flops from being merged, so the copies of a register made for fan-out would collapse into one.
# The flip-flops that drive a kept wire take the attribute themselves.
yosys setattr -set keep 1 {w:*} {a:keep} %i %ci1 {t:$*dff*} %i

# The kept flip-flops are split into single bits. wreduce takes a word whose data bits are all one
# signal for a sign extension and folds it into one bit whatever its attributes, so a register of
# one-bit copies (first_group_reg of the calibration) would still end up as one flip-flop.
yosys simplemap {t:$*dff*} {a:keep} %i

# The single bits are mapped to the platform's flip-flop at once (keep_dff_map.v, the cell the flow
# maps every other flip-flop to). Left as fine-grained cells with an enable or a synchronous reset,
# they stop the hierarchical flow, whose size estimate (keep_hierarchy -min_cost) has no cost for
# those types and throws. The flow turns enables and resets into logic before its own mapping in
# any case. The kept bits are the only fine-grained flip-flops at this point.
yosys dfflegalize -cell {$_DFF_P_} 01 {t:$_*DFF*}
yosys techmap -map [file join [file dirname [info script]] keep_dff_map.v] {t:$_DFF_P_}
yosys setattr -set keep 1 {t:DFFHQx4_ASAP7_75t_R}

# The frontend gives every instance its own module, so the lane groups of the equalizer and the
# two slicers would be synthesized once per instance. Modules with the same netlist are merged
# here, and the kept module takes the definition name when it is the only body of its definition.
set merge_dump $::env(OBJECTS_DIR)/merge_copies.rtlil
yosys write_rtlil $merge_dump
set merge_script [file join [file dirname [info script]] merge_copies.py]
set merge_classes [exec $::env(PYTHON_EXE) $merge_script $merge_dump]
file delete $merge_dump

foreach merge_class [split $merge_classes "\n"] {
  set merge_names [lassign $merge_class merge_target]
  set merge_first [lindex $merge_names 0]
  if {$merge_first ne $merge_target} {
    yosys rename $merge_first $merge_target
  }
  foreach merge_name $merge_names {
    yosys chtype -map $merge_name $merge_target
  }
  puts "merge_copies: $merge_target kept for [llength $merge_names] instance bodies"
}

# drop the copies that are no longer instantiated
yosys hierarchy -top $::env(DESIGN_NAME)
