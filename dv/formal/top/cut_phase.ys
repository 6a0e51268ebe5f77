# the pass 2 model is cut like the completion model
script cut_completion.ys
