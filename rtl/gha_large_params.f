-GN_REQ=16
-GSF_WAYS=16
-GSF_SETS=4096
-GN_TRK=128
-GN_RD=96
