#!/usr/bin/env tclsh
# Only the files under the top are listed, so a unit can be synthesized while
# other units in the tree are still being edited.

lassign $argv root top
if {$root eq "" || $top eq ""} {
  puts stderr "usage: rtl_files.tcl ROOT TOP"
  exit 1
}

proc read_text {path} {
  set channel [open $path r]
  set text [read $channel]
  close $channel
  return $text
}

# source list
set list_file [file join $root rtl pg_rtl.f]
set sources {}
if {[file exists $list_file]} {
  foreach line [split [read_text $list_file] "\n"] {
    set line [string trim $line]
    if {![regexp {\.s?v$} $line]} {
      continue
    }
    if {[file pathtype $line] ne "absolute"} {
      set line [file join $root $line]
    }
    lappend sources $line
  }
} else {
  set package [file join $root rtl pg_pkg.sv]
  lappend sources $package
  foreach path [lsort [glob -directory [file join $root rtl] *.sv]] {
    if {$path ne $package} {
      lappend sources $path
    }
  }
}

# the macro models are always offered, synthesis blackboxes them
foreach path [lsort [glob -nocomplain -directory [file join $root rtl macros] *.sv]] {
  if {[lsearch -exact $sources $path] < 0} {
    lappend sources $path
  }
}

# definitions and references
set definer [dict create]
set packages {}
foreach path $sources {
  if {![file exists $path]} {
    puts stderr "rtl_files.tcl: missing source $path"
    exit 1
  }
  set text [regsub -all {//[^\n]*} [read_text $path] ""]
  dict set texts $path $text
  foreach {match name} [regexp -all -inline -line {^\s*module\s+(?:automatic\s+|static\s+)?(\w+)} $text] {
    dict set definer $name $path
  }
  if {[regexp -line {^\s*package\s+\w+} $text]} {
    lappend packages $path
  }
}

if {![dict exists $definer $top]} {
  puts stderr "rtl_files.tcl: no source defines module $top"
  exit 1
}

# closure over instantiated modules
set needed [list [dict get $definer $top]]
set pending $needed
while {[llength $pending] > 0} {
  set pending [lassign $pending path]
  set text [dict get $texts $path]
  dict for {name source} $definer {
    if {[lsearch -exact $needed $source] >= 0} {
      continue
    }
    if {[regexp "\\m${name}\\M\\s*(#|\\w+\\s*\\()" $text]} {
      lappend needed $source
      lappend pending $source
    }
  }
}

foreach path $sources {
  if {[lsearch -exact $packages $path] >= 0} {
    puts $path
  }
}
foreach path $sources {
  if {[lsearch -exact $needed $path] >= 0 && [lsearch -exact $packages $path] < 0} {
    puts $path
  }
}
