[tasks]
tags64 prove
tags8 prove
tags16 prove
cover

[options]
prove: mode prove
tags64: depth 12
tags8: depth 12
tags16: depth 12
cover: mode cover
cover: depth 12

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
tags64: read_slang grl_pkg.sv grl_hif_pkg.sv grl_ram_1r1w.sv grl_hif_admit.sv grl_hif_tags.sv grl_hif_tags_formal.sv --top grl_hif_tags_formal -G COUNT_CHECK=0
tags8: read_slang grl_pkg.sv grl_hif_pkg.sv grl_ram_1r1w.sv grl_hif_admit.sv grl_hif_tags.sv grl_hif_tags_formal.sv --top grl_hif_tags_formal
tags16: read_slang grl_pkg.sv grl_hif_pkg.sv grl_ram_1r1w.sv grl_hif_admit.sv grl_hif_tags.sv grl_hif_tags_formal.sv --top grl_hif_tags_formal
cover: read_slang grl_pkg.sv grl_hif_pkg.sv grl_ram_1r1w.sv grl_hif_admit.sv grl_hif_tags.sv grl_hif_tags_formal.sv --top grl_hif_tags_formal
prep -top grl_hif_tags_formal

[files]
tags64: repo/rtl/common/grl_pkg.sv
tags8: grl_pkg.sv gen/grl_pkg_tags8.sv
tags16: grl_pkg.sv gen/grl_pkg_tags16.sv
cover: grl_pkg.sv gen/grl_pkg_tags8.sv
repo/rtl/hif/grl_hif_pkg.sv
repo/rtl/common/grl_ram_1r1w.sv
repo/rtl/hif/grl_hif_admit.sv
repo/rtl/hif/grl_hif_tags.sv
repo/dv/formal/grl_hif_tags_formal.sv
