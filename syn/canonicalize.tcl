# Synthesis canonicalization hook

# Map indexed selects to multiplexers early, because the check pass of the
# coarse synthesis takes hours on the wide selects of the FDMT tables
bmuxmap
