# OpenSTA at the slow corner (ASAP7 SS libraries and the macros' Liberty files) on one synthesized
# netlist of `make synth`, before placement: no wire parasitics, ideal clocks. Environment:
# DNB_RESULTS (the run's results folder), DNB_LIBS (Liberty files), DNB_SDC.
# Prints, per clock and per top-level unit instance (and per instance path below a unit, as
# u_unit/u_sub), the worst setup slack of the paths that end there, as
# "SLACK <clock> <instance or top> <ps>", and "NOPATH <clock>" for a clock without
# paths; the clock crossings bounded by set_max_delay in the SDC form their own group, printed
# as clock "crossing". Resets are not yet buffered before placement, so paths from the reset
# synchronizers are left out here (the condition for timing a netlist before placement: data
# pins only); the paths from the reset ports into them are false in the SDC (asynchronous
# requests); every other path is timed.
foreach lib $::env(DNB_LIBS) {
  read_liberty $lib
}
read_verilog $::env(DNB_RESULTS)/1_2_yosys.v
link_design dnb_d2d_top
read_sdc $::env(DNB_SDC)

set reset_syncs [get_cells -quiet {u_lrst* u_arst* u_prst* u_sbrst*}]
if {[llength $reset_syncs] == 0} {
  error "no reset synchronizer cells found at the top level"
}
set_false_path -from $reset_syncs

foreach {clk group} {lclk lclk aclk aclk pclk pclk sbclk sbclk crossing {path delay}} {
  set paths [find_timing_paths -path_group [list $group] -sort_by_slack \
    -group_path_count 1000000 -endpoint_path_count 1]
  if {[llength $paths] == 0} {
    puts "NOPATH $clk"
    continue
  }
  set worst [dict create]
  foreach p $paths {
    set ep [get_full_name [get_property $p endpoint]]
    set slack [get_property $p slack]
    set unit top
    regexp {^(u_[A-Za-z0-9_]+)/} $ep -> unit
    if {![dict exists $worst $unit] || $slack < [dict get $worst $unit]} {
      dict set worst $unit $slack
    }
    # The unit's kept submodules: every instance prefix below the unit (the endpoint's last
    # two names are its cell and pin).
    set names [split $ep /]
    for {set n 2} {$n <= [llength $names] - 2} {incr n} {
      set sub [join [lrange $names 0 [expr {$n - 1}]] /]
      if {$unit ne "top" && (![dict exists $worst $sub] || $slack < [dict get $worst $sub])} {
        dict set worst $sub $slack
      }
    }
  }
  dict for {unit slack} $worst {
    puts [format "SLACK %s %s %.1f" $clk $unit $slack]
  }
}

# Paths from one clock to another that no crossing bound of the SDC covers: they are timed as
# synchronous paths in the capturing clock's group. Printed as "UNBOUNDED <count>", with the
# first few listed.
set unbounded 0
foreach src {lclk aclk pclk sbclk} {
  foreach dst {lclk aclk pclk sbclk} {
    if {$src eq $dst} {
      continue
    }
    foreach p [find_timing_paths -from [get_clocks $src] -to [get_clocks $dst] \
        -path_group [list $dst] -group_path_count 100000 -endpoint_path_count 1] {
      incr unbounded
      if {$unbounded <= 5} {
        puts [format "CROSSING %s %s %s -> %s" $src $dst \
          [get_full_name [get_property $p startpoint]] [get_full_name [get_property $p endpoint]]]
      }
    }
  }
}
puts "UNBOUNDED $unbounded"
