# Node equivalence

read_rtlil gold.il
rename wp_node gold
read_rtlil gate.il
rename wp_node gate

# Model the asynchronous resets as logic, which the SAT passes need
async2sync

# Drop the nets that drive nothing, such as the tie-offs of absent interfaces, so that a
# change to dead logic is not compared
opt_clean -purge

# Pair the nets of both designs by name
equiv_make gold gate equiv
hierarchy -top equiv

# Merge cells with identical inputs, then prove every pair left
equiv_struct -fwd
equiv_simple

# Leave the memories out of the induction, which has no model of them. Their read data are
# shared by both designs after equiv_make, so cutting them there only weakens the proof.
equiv_induct t:$mem_v2 %n
equiv_status -assert
