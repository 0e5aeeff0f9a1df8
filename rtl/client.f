-GENTERPRISE=0
-f rtl/units.f
