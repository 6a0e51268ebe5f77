# the placed light model is cut like the light model
script cut_light.ys
