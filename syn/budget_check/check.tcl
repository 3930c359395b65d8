# delays given to one port bit in a budget file
proc budget_of {file port} {
  set channel [open $file]
  set lines [split [read $channel] "\n"]
  close $channel
  set found {}
  foreach line $lines {
    if {[regexp {^  \{([^\}]*)\} (-?[0-9.]+)$} $line -> bit value] && $bit eq $port} {
      lappend found $value
    }
  }
  return $found
}

lassign $argv pass_file sink_file io_max available
set failures 0

# a is a stage input that only passes through u_pass
set a_delay [budget_of $pass_file a]
if {[llength $a_delay] != 1 || $a_delay != $io_max} {
  puts "FAIL input a of budget_pass: $a_delay, expected the stage's input delay $io_max"
  incr failures
}

# y is shared by u_pass and u_sink, so their budgets add up to the stage's
set y_out [budget_of $pass_file y]
set y_in [budget_of $sink_file y]
if {[llength $y_out] != 1 || [llength $y_in] != 1 || abs($y_out + $y_in - $available) > 0.11} {
  puts "FAIL bit y: output delay $y_out of budget_pass and input delay $y_in of budget_sink, expected a sum of\
    $available"
  incr failures
}

if {$failures == 0} {
  puts "PASS budget_check"
}
exit [expr {$failures > 0}]
