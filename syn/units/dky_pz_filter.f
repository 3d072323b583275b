// The lane carries its hit settings through the filter as a tag of 20 bits
-GTAG_W=20
