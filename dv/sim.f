-f rtl/zci.f
