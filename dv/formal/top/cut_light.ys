# the light job model is cut like the completion model
script cut_completion.ys
# Storage and pipeline registers without reset start at zero rather than free, so that the
# frames before the job fold to constants. The proof then covers that initial state only.
setundef -zero -init
