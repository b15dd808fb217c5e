# =============================================================================
# gpl_post.tcl : share tie cells between nearby loads
# =============================================================================
# The library has no flop without a reset pin, so every register of the
# synchronous design ties RESET_B high, and the floorplan gives each load a
# tie cell of its own. After global placement the ties are merged per 25 um
# bin, up to twelve loads each, which removes most of them from routing.
proc ksl_share_ties {} {
  set block      [ord::get_db_block]
  set bin_size   [ord::microns_to_dbu 25]
  set max_loads  12
  set tie_cells  {sg13g2_tiehi L_HI sg13g2_tielo L_LO}

  foreach {master port} $tie_cells {
    array unset bins
    set before 0
    foreach inst [$block getInsts] {
      if {[[$inst getMaster] getName] ne $master} {
        continue
      }
      incr before
      lassign [$inst getLocation] x y
      lappend bins([expr {$x / $bin_size}],[expr {$y / $bin_size}]) $inst
    }

    # Keep the first tie of every group and move the other loads onto it
    set removed 0
    foreach key [array names bins] {
      set group_insts $bins($key)
      set kept_net ""
      set loads 0
      foreach inst $group_insts {
        set net [[$inst findITerm $port] getNet]

        # A tie that drives a port keeps its own net, which the port needs
        if {[llength [$net getBTerms]] > 0} {
          continue
        }

        set net_loads [expr {[llength [$net getITerms]] - 1}]
        if {$kept_net eq "" || $loads + $net_loads > $max_loads} {
          set kept_net $net
          set loads $net_loads
          continue
        }
        foreach iterm [$net getITerms] {
          if {[$iterm getInst] ne $inst} {
            $iterm disconnect
            $iterm connect $kept_net
          }
        }
        incr loads $net_loads
        odb::dbInst_destroy $inst
        odb::dbNet_destroy $net
        incr removed
      }
    }
    puts "Tie sharing: $master $before instances, $removed removed"
  }
}

ksl_share_ties
