# the light job model is cut like the completion model
script cut_completion.ys
