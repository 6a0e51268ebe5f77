# the light job model is cut like the completion model
script cut_completion.ys
# Storage and pipeline registers without reset start at zero rather than free. Unrolled from
# a free start they stay symbolic in every frame, which puts the model out of memory.
setundef -zero -init
