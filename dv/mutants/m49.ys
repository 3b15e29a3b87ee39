# The fault sets the Booth digit bits to 111 instead of 000 in the cycles in which no edge step
# is live. Both are the digit 0 (neither once, twice nor negative), so only the digit bits
# themselves differ. They are hidden from equiv_make, and every other wire, register and output
# must prove equal. ZONES = 4 keeps the mapped state rows small.
read_slang -DSYNTHESIS {rtl}/pkg/fw_pkg.sv {rtl}/pkg/fw_reg_pkg.sv {rtl}/common/fw_ram_1r1w.sv {rtl}/common/fw_booth_csa.sv {gold}/fw_cond_polarity.sv --top fw_cond_polarity -G ZONES=4
prep -top fw_cond_polarity
memory_map
opt_clean
rename -hide w:digit_bits
rename fw_cond_polarity gold
design -stash gold

read_slang -DSYNTHESIS {rtl}/pkg/fw_pkg.sv {rtl}/pkg/fw_reg_pkg.sv {rtl}/common/fw_ram_1r1w.sv {rtl}/common/fw_booth_csa.sv {gate}/fw_cond_polarity.sv --top fw_cond_polarity -G ZONES=4
prep -top fw_cond_polarity
memory_map
opt_clean
rename -hide w:digit_bits
rename fw_cond_polarity gate
design -stash gate

design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple -seq 2
equiv_induct -seq 2
equiv_status -assert
