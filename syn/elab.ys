# Initial values
select -assert-none a:init

# Latches
proc
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr

# Loops, undriven and multiply driven nets
# read_slang gives every calling process its own driver of a static function
# variable or a shared loop variable, so unused nets are removed before check.
opt_clean
flatten
check -assert
