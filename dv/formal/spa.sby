# Superpage array at four entries and four slots, both entry formats

[tasks]
dedup
tag
nested

[options]
dedup: mode prove
tag: mode prove
dedup: depth 3
tag: depth 3
nested: mode cover
nested: depth 6
timeout 120

[engines]
dedup: smtbmc yices
tag: smtbmc yices
nested: smtbmc yices

[script]
dedup: read_slang -G SP_ENTRIES=4 -G SLOTS=4 -G DEDUP=1 --top vt_spa_formal vt_spa_formal.sv vt_spa.v
tag: read_slang -G SP_ENTRIES=4 -G SLOTS=4 -G DEDUP=0 --top vt_spa_formal vt_spa_formal.sv vt_spa.v
nested: read_slang -G SP_ENTRIES=4 -G SLOTS=4 -G DEDUP=1 --top vt_spa_formal vt_spa_formal.sv vt_spa.v
prep -top vt_spa_formal

[files]
vt_spa_formal.sv
../../rtl/vt_spa.v
../../rtl/vt_defs.vh
