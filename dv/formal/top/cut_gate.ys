# every ram read and every product becomes a free value
cutpoint t:$mul
cutpoint t:$memrd_v2
opt_clean
opt_mem
script cone.ys
