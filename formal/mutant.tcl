# Mutant of one unit for an equivalence miter

# Find the row of the deliberate test bug, or for the ID none copy the coordinator as it is
if {$argc != 1} {
    error "usage: tcl mutant.tcl ID|none"
}
set id [lindex $argv 0]
set faulty {}
if {$id ne "none"} {
    set row {}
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
    set faulty [file tail $path]
}

# Write the faulty file as a renamed copy with the fault
# For the coordinator both of its files are written, so that the coordinator
# copy can instantiate the classifier copy whichever file the row changes.
set names [list $faulty]
if {$id eq "none" || $faulty in {pml_coord.sv pml_fault_class.sv}} {
    set names {pml_fault_class.sv pml_coord.sv}
}
foreach name $names {
    set source [open $name r]
    set lines [split [read -nonewline $source] "\n"]
    close $source

    # Put the new text in place of the old, on its line or on the one line that holds it
    if {$name eq $faulty} {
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
        yosys log "mutant: $id written to [file rootname $name]_mutant.sv, line [expr {$index + 1}]: $new\n"
    }

    # Rename the module so that it can sit beside the original
    set module [file rootname $name]
    set header [lsearch -regexp $lines "^module\\s+$module\\M"]
    if {$header < 0} {
        error "mutant: $name declares no module $module"
    }
    lset lines $header [regsub "^module\\s+$module\\M" [lindex $lines $header] "module ${module}_mutant"]

    # Point the coordinator copy at the classifier copy
    if {$name eq "pml_coord.sv"} {
        set instance [lsearch -all -regexp $lines {^\s*pml_fault_class\M}]
        if {[llength $instance] != 1} {
            error "mutant: $name does not instantiate pml_fault_class exactly once"
        }
        set index [lindex $instance 0]
        lset lines $index [regsub {pml_fault_class\M} [lindex $lines $index] pml_fault_class_mutant]
    }

    set target [open ${module}_mutant.sv w]
    puts $target [join $lines "\n"]
    close $target
}
if {$id eq "none"} {
    yosys log "mutant: plain copies written to pml_fault_class_mutant.sv and pml_coord_mutant.sv\n"
}
