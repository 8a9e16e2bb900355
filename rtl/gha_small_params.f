-GN_REQ=4
-GSF_WAYS=8
-GSF_SETS=1024
-GN_TRK=32
-GN_RD=24
