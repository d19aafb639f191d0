rtl/model/fakeram_256x64.v
rtl/model/fakeram_256x128.v
