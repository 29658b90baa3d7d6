# Elaboration check of one build, chosen by ERM_FILES, ERM_VARIANT and ERM_LANES
yosys -import
set files [list]
foreach line [split [read [open $::env(ERM_FILES)]] "\n"] {
  set line [string trim $line]
  if {$line ne "" && ![string match "#*" $line] && ![string match "+*" $line]} {
    lappend files $line
  }
}
read_slang -Irtl --top erm_dpas -G VARIANT=$::env(ERM_VARIANT) -G LANES=$::env(ERM_LANES) {*}$files
hierarchy -check -top erm_dpas
yosys proc
flatten
opt_clean
select -assert-none {t:$dlatch} {t:$adlatch} {t:$dlatchsr} {t:$sr}
check -assert
