-GENTERPRISE=1
-f rtl/units.f
