# Mutant of one RTL file

# Find the row of the deliberate test bug, or for the ID none copy the coordinator as it is
if {$argc != 1} {
    error "usage: tcl mutant.tcl ID|none"
}
set id [lindex $argv 0]
set name pml_coord.sv
set row {}
if {$id ne "none"} {
    set table [open mutants.tsv r]
    foreach entry [split [read $table] "\n"] {
        set fields [split $entry "\t"]
        if {[lindex $fields 0] eq $id} {
            set row $fields
        }
    }
    close $table
    if {[llength $row] != 8} {
        error "mutant: $id is not a row of mutants.tsv"
    }
    lassign $row _ path number old new
    set name [file tail $path]
}
set source [open $name r]
set lines [split [read -nonewline $source] "\n"]
close $source

# Put the new text in place of the old, on its line or on the one line that holds it
if {$id ne "none"} {
    set index [expr {$number - 1}]
    if {[string trim [lindex $lines $index]] ne $old} {
        set found [lsearch -all -exact [lmap line $lines {string trim $line}] $old]
        if {[llength $found] != 1} {
            error "mutant: $path:$number no longer holds the old text of $id"
        }
        set index [lindex $found 0]
    }
    set text [lindex $lines $index]
    regexp {^\s*} $text indent
    lset lines $index "$indent$new"
}

# Rename the module so that it can sit beside the original
set module [file rootname $name]
set header [lsearch -regexp $lines "^module\\s+$module\\M"]
if {$header < 0} {
    error "mutant: $name declares no module $module"
}
lset lines $header [regsub "^module\\s+$module\\M" [lindex $lines $header] "module ${module}_mutant"]

# Write the mutant beside the original
set target [open ${module}_mutant.sv w]
puts $target [join $lines "\n"]
close $target
if {$id eq "none"} {
    yosys log "mutant: plain copy written to ${module}_mutant.sv\n"
} else {
    yosys log "mutant: $id written to ${module}_mutant.sv, line [expr {$index + 1}]: $new\n"
}
