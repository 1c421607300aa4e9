[options]
mode bmc
depth 3

[engines]
smtbmc bitwuzla
