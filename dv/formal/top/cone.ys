# cone of the properties and assumptions, first by cell, then by bit
select -set cone t:$check %ci*
delete @cone %n
opt_clean
memory_map -keepdc
opt -keepdc -fast
techmap
opt -keepdc -fast
setundef -undriven -anyseq
setundef -anyseq
opt_clean
select -set cone t:$check %ci*
delete @cone %n
opt_clean
opt -keepdc -fast
