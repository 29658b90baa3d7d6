# Elaboration check of the LP build
yosys -import
set files [list]
foreach line [split [read [open rtl/erm_dpas_lp.f]] "\n"] {
  set line [string trim $line]
  if {$line ne "" && ![string match "#*" $line] && ![string match "+*" $line]} {
    lappend files $line
  }
}
read_slang -Irtl --top erm_dpas {*}$files
hierarchy -check -top erm_dpas
yosys proc
flatten
opt_clean
select -assert-none {t:$dlatch} {t:$adlatch} {t:$dlatchsr} {t:$sr}
check -assert
