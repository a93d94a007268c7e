# Clock tree synthesis with the RAM macro clocks balanced against the flops

# The tool builds the macro clock as a tree of its own, in which one buffer
# drives up to four macro clock pins over some 300 um of unbuffered wire, so
# the macros see the clock over 100 ps away from the flops. We drive each
# macro clock pin from a buffer of its own next to the pin instead, fed from
# a nearby net of the register tree, and remove the macro tree.

proc csd_pin_xy {iterm} {
  set box [$iterm getBBox]
  return [list [expr {([$box xMin] + [$box xMax]) / 2}] \
            [expr {([$box yMin] + [$box yMax]) / 2}]]
}

proc csd_sta_pin {iterm} {
  return [get_pins [[$iterm getInst] getName]/[[$iterm getMTerm] getName]]
}

proc csd_driver {net} {
  foreach iterm [$net getITerms] {
    if {[$iterm isOutputSignal]} { return $iterm }
  }
  return ""
}

proc csd_input {inst} {
  foreach iterm [$inst getITerms] {
    if {[$iterm isInputSignal]} { return $iterm }
  }
  return ""
}

proc csd_input_net {inst} {
  set iterm [csd_input $inst]
  if {$iterm eq "" || [$iterm getNet] eq "NULL"} { return "" }
  return [$iterm getNet]
}

proc csd_drives_net {inst} {
  foreach iterm [$inst getITerms] {
    if {[$iterm isOutputSignal] && [$iterm getNet] ne "NULL"} { return 1 }
  }
  return 0
}

proc csd_is_buffer {inst} {
  set master [$inst getMaster]
  return [expr {![$master isBlock] && [string match "BUF*" [$master getName]]}]
}

proc csd_mean_flop_latency {} {
  set sum 0.0
  set count 0
  foreach pin [all_registers -clock_pins] {
    set iterm [sta::sta_to_db_pin $pin]
    if {$iterm eq "NULL" || [[[$iterm getInst] getMaster] isBlock]} continue
    set arrival [get_property $pin arrival_max_rise]
    if {[string is double -strict $arrival]} {
      set sum [expr {$sum + $arrival}]
      incr count
    }
  }
  if {$count == 0} { return "" }
  return [expr {$sum / $count}]
}

# Walk up from the given nets and remove every buffer and net that no longer
# drives anything. Dummy loads of the tool count as nothing.
proc csd_remove_unloaded {block names} {
  while {[llength $names]} {
    set net [$block findNet [lindex $names 0]]
    set names [lrange $names 1 end]
    if {$net eq "NULL"} continue
    set loads 0
    set dummies {}
    foreach iterm [$net getITerms] {
      if {[$iterm isOutputSignal]} continue
      if {[csd_drives_net [$iterm getInst]]} {
        incr loads
      } else {
        lappend dummies [$iterm getInst]
      }
    }
    if {$loads || [llength [$net getBTerms]]} continue
    foreach dummy $dummies { odb::dbInst_destroy $dummy }
    set driver [csd_driver $net]
    if {$driver eq ""} {
      odb::dbNet_destroy $net
      continue
    }
    set inst [$driver getInst]
    set upstream [csd_input_net $inst]
    odb::dbInst_destroy $inst
    odb::dbNet_destroy $net
    if {$upstream ne ""} { lappend names [$upstream getName] }
  }
}

# Elmore delay in ps of a clock wire of the given length in dbu into one
# buffer input
proc csd_branch_delay {length dbu input_cap} {
  set scene [sta::cmd_scene]
  set r [expr {[est::wire_clk_resistance $scene] * 1e-6}]
  set c [expr {[est::wire_clk_capacitance $scene] * 1e-6}]
  set um [expr {double($length) / $dbu}]
  return [expr {$r * $um * ($c * $um / 2 + $input_cap) * 1e12}]
}

proc csd_legalize {} {
  set_placement_padding -global \
    -left $::env(CELL_PAD_IN_SITES_DETAIL_PLACEMENT) \
    -right $::env(CELL_PAD_IN_SITES_DETAIL_PLACEMENT)
  detailed_placement
}

proc csd_balance_macro_clocks {{per_level 3} {levels 3} {passes 4}} {
  set block [ord::get_db_block]
  set dbu [$block getDbUnitsPerMicron]

  # macro clock pins and the register tree by level above the flops
  # Blocks clocked by csd_array_clock are left alone
  set macro_pins {}
  set frontier [dict create]
  foreach pin [all_registers -clock_pins] {
    set iterm [sta::sta_to_db_pin $pin]
    if {$iterm eq "NULL" || [$iterm getNet] eq "NULL"} continue
    set master [[$iterm getInst] getMaster]
    if {[$master isBlock]} {
      if {[[$iterm getInst] getName] ni $::csd_array_blocks} {
        lappend macro_pins $iterm
      }
    } else {
      dict set frontier [[$iterm getNet] getName] [$iterm getNet]
    }
  }
  if {[llength $macro_pins] == 0 || [dict size $frontier] == 0} { return }

  set level_nets [dict create]
  set buffer_master ""
  for {set level 0} {$level < $levels} {incr level} {
    dict set level_nets $level [dict values $frontier]
    set next [dict create]
    dict for {name net} $frontier {
      set driver [csd_driver $net]
      if {$driver eq "" || ![csd_is_buffer [$driver getInst]]} continue
      if {$buffer_master eq ""} { set buffer_master [[$driver getInst] getMaster] }
      set upstream [csd_input_net [$driver getInst]]
      if {$upstream ne ""} { dict set next [$upstream getName] $upstream }
    }
    set frontier $next
  }
  if {$buffer_master eq ""} { return }
  set input_cap 0.0
  foreach lib_pin [get_lib_pins */[$buffer_master getName]/*] {
    if {[get_property $lib_pin direction] eq "input"} {
      set input_cap [expr {[get_property $lib_pin capacitance] * 1e-15}]
      break
    }
  }

  # one buffer just outside the macro edge nearest to each clock pin
  set offset [expr {3 * $dbu}]
  set old_nets {}
  set buffers {}
  set index 0
  foreach iterm $macro_pins {
    lassign [csd_pin_xy $iterm] px py
    set box [[$iterm getInst] getBBox]
    set edges [list \
      [list [expr {$px - [$box xMin]}] [expr {[$box xMin] - $offset}] $py] \
      [list [expr {[$box xMax] - $px}] [expr {[$box xMax] + $offset}] $py] \
      [list [expr {$py - [$box yMin]}] $px [expr {[$box yMin] - $offset}]] \
      [list [expr {[$box yMax] - $py}] $px [expr {[$box yMax] + $offset}]]]
    lassign [lindex [lsort -integer -index 0 $edges] 0] distance x y

    while {[$block findInst "clkbuf_macro_$index"] ne "NULL" \
             || [$block findNet "clknet_macro_$index"] ne "NULL"} {
      incr index
    }
    lappend old_nets [[$iterm getNet] getName]
    set inst [odb::dbInst_create $block $buffer_master "clkbuf_macro_$index"]
    $inst setLocation $x $y
    $inst setPlacementStatus PLACED
    set net [odb::dbNet_create $block "clknet_macro_$index"]
    $net setSigType CLOCK
    $iterm disconnect
    $iterm connect $net
    foreach buffer_iterm [$inst getITerms] {
      if {[$buffer_iterm isOutputSignal]} { $buffer_iterm connect $net }
    }
    lappend buffers [list $iterm $inst]
    incr index
  }
  csd_remove_unloaded $block $old_nets
  csd_legalize

  # nearest nets of each level, first tap one level above the flops
  set entries {}
  foreach entry $buffers {
    lassign $entry iterm inst
    lassign [csd_pin_xy [csd_input $inst]] bx by
    set candidates {}
    dict for {level nets} $level_nets {
      set ranked {}
      foreach net $nets {
        set best ""
        foreach load [$net getITerms] {
          if {[$load isOutputSignal]} continue
          lassign [csd_pin_xy $load] x y
          set d [expr {abs($x - $bx) + abs($y - $by)}]
          if {$best eq "" || $d < [lindex $best 0]} {
            set best [list $d $net $level $load]
          }
        }
        if {$best ne ""} { lappend ranked $best }
      }
      set ranked [lsort -real -index 0 $ranked]
      lappend candidates {*}[lrange $ranked 0 [expr {$per_level - 1}]]
    }
    set tap [lindex $candidates 0]
    foreach candidate $candidates {
      if {[lindex $candidate 2] == 1} {
        set tap $candidate
        break
      }
    }
    [csd_input $inst] connect [lindex $tap 1]
    lappend entries [list $iterm $inst $tap $candidates]
  }
  estimate_parasitics -placement
  set target [csd_mean_flop_latency]

  # target of each macro clock
  # A fake RAM wants 50 ps of hold on every input pin, which is more than the
  # clock-to-output delay of the register that drives it, so a macro clocked
  # with its registers needs hold buffers on every pin, and the channels of a
  # block with many macros overflow. With CSD_MACRO_CLOCK_LEAD set, a macro
  # takes its clock that many ps ahead of the mean of its driving registers.
  set targets [dict create]
  set lead ""
  if {[info exists ::env(CSD_MACRO_CLOCK_LEAD)]} { set lead $::env(CSD_MACRO_CLOCK_LEAD) }
  set flop_clocks [dict create]
  if {$lead ne ""} {
    foreach pin [all_registers -clock_pins] {
      set flop_iterm [sta::sta_to_db_pin $pin]
      if {$flop_iterm eq "NULL" || [[[$flop_iterm getInst] getMaster] isBlock]} continue
      dict set flop_clocks [[$flop_iterm getInst] getName] $pin
    }
  }
  foreach entry $entries {
    lassign $entry iterm inst
    dict set targets $inst $target
    if {$lead eq ""} continue
    set sum 0.0
    set count 0
    foreach pin_iterm [[$iterm getInst] getITerms] {
      if {![$pin_iterm isInputSignal] || $pin_iterm eq $iterm || [$pin_iterm getNet] eq "NULL"} continue
      set driver [csd_driver [$pin_iterm getNet]]
      if {$driver eq ""} continue
      set name [[$driver getInst] getName]
      if {![dict exists $flop_clocks $name]} continue
      set arrival [get_property [dict get $flop_clocks $name] arrival_max_rise]
      if {![string is double -strict $arrival]} continue
      set sum [expr {$sum + $arrival}]
      incr count
    }
    if {$count} { dict set targets $inst [expr {$sum / $count - $lead}] }
  }

  # The arrival at a candidate's nearest load is a poor guide on a long
  # leaf net, so every pass tries the most promising untried candidate of
  # each macro that is more than 10 ps off and keeps it only if it measures
  # closer to the flops.
  set best [dict create]
  set tried [dict create]
  foreach entry $entries {
    lassign $entry iterm inst tap candidates
    dict set best $inst [list $tap [get_property [csd_sta_pin $iterm] arrival_max_rise]]
    dict set tried $inst [list [lindex $tap 1]]
  }
  for {set pass 0} {$pass < $passes} {incr pass} {
    set trials {}
    foreach entry $entries {
      lassign $entry iterm inst tap candidates
      lassign [dict get $best $inst] best_tap latency
      if {abs($latency - [dict get $targets $inst]) <= 10.0} continue
      set input [csd_input $inst]
      set own [expr {$latency - [get_property [csd_sta_pin $input] arrival_max_rise]}]
      set trial ""
      foreach candidate $candidates {
        if {[lindex $candidate 1] in [dict get $tried $inst]} continue
        set arrival [get_property [csd_sta_pin [lindex $candidate 3]] arrival_max_rise]
        if {![string is double -strict $arrival]} continue
        set error [expr {abs($arrival + $own + [csd_branch_delay [lindex $candidate 0] $dbu $input_cap] - [dict get $targets $inst])}]
        if {$trial eq "" || $error < [lindex $trial 0]} { set trial [list $error $candidate] }
      }
      if {$trial eq ""} continue
      set candidate [lindex $trial 1]
      dict lappend tried $inst [lindex $candidate 1]
      $input disconnect
      $input connect [lindex $candidate 1]
      lappend trials [list $iterm $inst $candidate]
    }
    if {[llength $trials] == 0} break
    estimate_parasitics -placement

    set reverted 0
    foreach trial $trials {
      lassign $trial iterm inst candidate
      set latency [get_property [csd_sta_pin $iterm] arrival_max_rise]
      lassign [dict get $best $inst] best_tap best_latency
      set goal [dict get $targets $inst]
      if {abs($latency - $goal) < abs($best_latency - $goal)} {
        dict set best $inst [list $candidate $latency]
      } else {
        set input [csd_input $inst]
        $input disconnect
        $input connect [lindex $best_tap 1]
        incr reverted
      }
    }
    if {$reverted} { estimate_parasitics -placement }
  }

  foreach entry $entries {
    lassign $entry iterm inst
    set tap [lindex [dict get $best $inst] 0]
    puts [format "Macro clock %s from %s, level %d, %.1f um, %.1f ps (target %.1f ps)" \
            [[$iterm getInst] getName] [[lindex $tap 1] getName] [lindex $tap 2] \
            [expr {double([lindex $tap 0]) / $dbu}] \
            [get_property [csd_sta_pin $iterm] arrival_max_rise] [dict get $targets $inst]]
  }
}

# Clock tree of an array of hardened blocks
#
# The tool puts the clock pins of our hardened blocks on its macro tree,
# whose buffers cannot sit over the csd_gmatch array and end up far from the
# pins, so that neighbouring cells of the array saw their clocks up to 400 ps
# apart. We build a tree of our own instead, an H-tree that halves the array
# at every level, with one buffer in the channel at the centre of each group
# and one beside each clock pin. Its root is tapped from the register tree so
# that the flops inside the blocks, behind their own internal clock latency,
# see the clock when the flops of the parent do. A parent asks for it with
# CSD_ARRAY_CLOCK in its config.

proc csd_internal_latency {master} {
  foreach file $::env(WC_LIB_FILES) {
    if {[file tail $file] ne "${master}_WC.lib"} continue
    set handle [open $file r]
    set text [read $handle]
    close $handle
    if {[regexp {max_clock_tree_path;\s*cell_rise\(scalar\)\s*\{\s*values\("([-0-9.]+)"\)} \
           $text -> latency]} {
      return $latency
    }
  }
  puts "Block clocks: no internal clock latency of $master in its slow model, 0 ps taken"
  return 0.0
}

proc csd_place_buffer {block master name x y} {
  set inst [odb::dbInst_create $block $master $name]
  $inst setLocation [expr {round($x)}] [expr {round($y)}]
  $inst setPlacementStatus PLACED
  return $inst
}

proc csd_buffer_output {inst net} {
  foreach iterm [$inst getITerms] {
    if {[$iterm isOutputSignal]} { $iterm connect $net }
  }
}

proc csd_new_clock_net {block name} {
  set net [odb::dbNet_create $block $name]
  $net setSigType CLOCK
  return $net
}

# Clock buffer of one group of the array, with the tree below it
proc csd_array_node {block master grid row0 row1 col0 col1 prefix} {
  upvar #0 csd_array_geometry geometry
  if {$row1 - $row0 == 1 && $col1 - $col0 == 1} {
    set iterm [dict get $grid $row0,$col0]
    lassign [csd_pin_xy $iterm] px py
    set box [[$iterm getInst] getBBox]
    set x [expr {[$box xMin] - [dict get $geometry offset]}]
    set inst [csd_place_buffer $block $master "clkbuf_${prefix}" $x $py]
    set net [csd_new_clock_net $block "clknet_${prefix}"]
    $iterm disconnect
    $iterm connect $net
    csd_buffer_output $inst $net
    return $inst
  }

  # halve the longer side, the buffer at the centre of the group
  set x0 [lindex [dict get $geometry columns] $col0 0]
  set x1 [lindex [dict get $geometry columns] [expr {$col1 - 1}] 1]
  set y0 [lindex [dict get $geometry rows] $row0 0]
  set y1 [lindex [dict get $geometry rows] [expr {$row1 - 1}] 1]
  set inst [csd_place_buffer $block $master "clkbuf_${prefix}" \
              [expr {($x0 + $x1) / 2}] [expr {($y0 + $y1) / 2}]]
  set net [csd_new_clock_net $block "clknet_${prefix}"]
  csd_buffer_output $inst $net
  if {$col1 - $col0 >= $row1 - $row0} {
    set middle [expr {($col0 + $col1) / 2}]
    set children [list [list $row0 $row1 $col0 $middle] [list $row0 $row1 $middle $col1]]
  } else {
    set middle [expr {($row0 + $row1) / 2}]
    set children [list [list $row0 $middle $col0 $col1] [list $middle $row1 $col0 $col1]]
  }
  set index 0
  foreach child $children {
    lassign $child r0 r1 c0 c1
    set child_inst [csd_array_node $block $master $grid $r0 $r1 $c0 $c1 "${prefix}_$index"]
    [csd_input $child_inst] connect $net
    incr index
  }
  return $inst
}

proc csd_clock_nets {} {
  set nets {}
  foreach net [[ord::get_db_block] getNets] {
    if {[$net getSigType] ne "CLOCK"} continue
    set driver [csd_driver $net]
    if {$driver eq "" || ![csd_is_buffer [$driver getInst]]} continue
    lappend nets $net
  }
  return $nets
}

proc csd_mean_pin_latency {iterms} {
  set sum 0.0
  foreach iterm $iterms {
    set sum [expr {$sum + [get_property [csd_sta_pin $iterm] arrival_max_rise]}]
  }
  return [expr {$sum / [llength $iterms]}]
}

set ::csd_array_blocks {}

proc csd_array_clock {{passes 4}} {
  if {![info exists ::env(CSD_ARRAY_CLOCK)] || $::env(CSD_ARRAY_CLOCK) eq ""} { return }
  set block [ord::get_db_block]
  set dbu [$block getDbUnitsPerMicron]

  # clock pins of the hardened blocks, by row and column
  set pins {}
  foreach pin [all_registers -clock_pins] {
    set iterm [sta::sta_to_db_pin $pin]
    if {$iterm eq "NULL" || [$iterm getNet] eq "NULL"} continue
    set master [[$iterm getInst] getMaster]
    if {[$master isBlock] && [$master getName] in $::env(BLOCKS)} {
      lappend pins $iterm
    }
  }
  if {[llength $pins] < 2} { return }
  set masters [lsort -unique [lmap iterm $pins {[[$iterm getInst] getMaster] getName}]]
  set xs {}
  set ys {}
  foreach iterm $pins {
    set box [[$iterm getInst] getBBox]
    lappend xs [list [$box xMin] [$box xMax]]
    lappend ys [list [$box yMin] [$box yMax]]
  }
  set columns [lsort -unique -integer -index 0 $xs]
  set rows [lsort -unique -integer -index 0 $ys]
  set grid [dict create]
  foreach iterm $pins {
    set box [[$iterm getInst] getBBox]
    set row [lsearch -integer -index 0 $rows [$box yMin]]
    set column [lsearch -integer -index 0 $columns [$box xMin]]
    dict set grid $row,$column $iterm
  }
  if {[dict size $grid] != [llength $rows] * [llength $columns]} {
    puts "Block clocks: [llength $pins] blocks are not a full array, left to the tool"
    return
  }
  set ::csd_array_geometry [dict create columns $columns rows $rows offset [expr {3 * $dbu}]]
  set ::csd_array_blocks [lmap iterm $pins {[$iterm getInst] getName}]

  # drop the tool's tree of the block clock pins
  set old_nets [lsort -unique [lmap iterm $pins {[$iterm getNet] getName}]]
  set buffer_master ""
  foreach net [csd_clock_nets] {
    set buffer_master [[[csd_driver $net] getInst] getMaster]
    break
  }
  foreach iterm $pins { $iterm disconnect }
  csd_remove_unloaded $block $old_nets
  set root [csd_array_node $block $buffer_master $grid 0 [llength $rows] 0 [llength $columns] \
              "block_array"]
  csd_legalize

  # tap the register tree so that the flops in the blocks meet the parent's
  set internal [csd_internal_latency [lindex $masters 0]]
  set target [expr {[csd_mean_flop_latency] - $internal}]
  lassign [csd_pin_xy [csd_input $root]] rx ry
  set candidates {}
  foreach net [csd_clock_nets] {
    if {[string match "clknet_block_array*" [$net getName]]} continue
    set best ""
    foreach load [$net getITerms] {
      if {[$load isOutputSignal]} continue
      lassign [csd_pin_xy $load] x y
      set d [expr {abs($x - $rx) + abs($y - $ry)}]
      if {$best eq "" || $d < [lindex $best 0]} { set best [list $d $load] }
    }
    if {$best eq ""} continue
    set arrival [get_property [csd_sta_pin [csd_driver $net]] arrival_max_rise]
    if {![string is double -strict $arrival]} continue
    lappend candidates [list $net $arrival [lindex $best 0]]
  }
  set candidates [lsort -real -index 1 $candidates]
  set tap [lindex $candidates 0]
  [csd_input $root] connect [lindex $tap 0]
  estimate_parasitics -placement
  set latency [csd_mean_pin_latency $pins]
  set tried [list [[lindex $tap 0] getName]]
  set best [list $tap $latency]
  for {set pass 0} {$pass < $passes} {incr pass} {
    lassign $best best_tap best_latency
    if {abs($best_latency - $target) <= 10.0} break
    set own [expr {$best_latency - [lindex $best_tap 1]}]
    set trial ""
    foreach candidate $candidates {
      if {[[lindex $candidate 0] getName] in $tried} continue
      set wire [csd_branch_delay [lindex $candidate 2] $dbu 0.0]
      set error [expr {abs([lindex $candidate 1] + $own + $wire - $target)}]
      if {$trial eq "" || $error < [lindex $trial 0]} { set trial [list $error $candidate] }
    }
    if {$trial eq ""} break
    set candidate [lindex $trial 1]
    lappend tried [[lindex $candidate 0] getName]
    [csd_input $root] disconnect
    [csd_input $root] connect [lindex $candidate 0]
    estimate_parasitics -placement
    set latency [csd_mean_pin_latency $pins]
    if {abs($latency - $target) < abs($best_latency - $target)} {
      set best [list $candidate $latency]
    }
  }
  lassign $best best_tap best_latency
  [csd_input $root] disconnect
  [csd_input $root] connect [lindex $best_tap 0]
  estimate_parasitics -placement

  set arrivals [lmap iterm $pins {get_property [csd_sta_pin $iterm] arrival_max_rise}]
  puts [format "Block clocks: %d pins of %s from %s, %.1f to %.1f ps (target %.1f ps, flops %.1f ps, internal %.1f ps)" \
          [llength $pins] [join $masters] [[lindex $best_tap 0] getName] \
          [tcl::mathfunc::min {*}$arrivals] [tcl::mathfunc::max {*}$arrivals] \
          $target [csd_mean_flop_latency] $internal]
}

if {[info commands csd_clock_tree_synthesis] eq ""} {
  rename clock_tree_synthesis csd_clock_tree_synthesis
  proc clock_tree_synthesis {args} {
    csd_clock_tree_synthesis {*}$args
    set_propagated_clock [all_clocks]
    csd_array_clock
    csd_balance_macro_clocks
  }
}
