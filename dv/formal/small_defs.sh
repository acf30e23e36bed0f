#!/bin/sh
# Write small/dbd_defs.vh, the shared definitions with fewer VNOs, pages and descriptors:
# small_defs.sh VNOS VNO_BITS PAGES DESCRIPTORS FULL_DEFS
set -e
mkdir -p small
sed -e "s/^localparam DBD_NVNO  *= [0-9]*;/localparam DBD_NVNO       = $1;/" \
    -e "s/^localparam DBD_VNO_W  *= [0-9]*;/localparam DBD_VNO_W      = $2;/" \
    -e "s/^localparam DBD_NPAGE  *= [0-9]*;/localparam DBD_NPAGE      = $3;/" \
    -e "s/^localparam DBD_NDESC  *= [0-9]*;/localparam DBD_NDESC      = $4;/" \
    "$5" >small/dbd_defs.vh
[ "$(grep -c "^localparam DBD_NVNO  *= $1;\|^localparam DBD_VNO_W  *= $2;\|^localparam DBD_NPAGE  *= $3;\|^localparam DBD_NDESC  *= $4;" small/dbd_defs.vh)" = 4 ]
