# Smallest and largest insertion delay to any clock sink, rising edge
proc hb_clock_insertion {corner} {
  sta::redirect_string_begin
  report_clock_latency -clocks [get_clocks clk] -scenes $corner -digits 3
  set text [sta::redirect_string_end]
  foreach line [split $text "\n"] {
    if {[regexp {^\s*(-?[0-9]+\.[0-9]+)\s+(-?[0-9]+\.[0-9]+)\s+latency$} $line -> early late]} {
      return [list $early $late]
    }
  }
  error "no clock latency reported at the $corner corner"
}
