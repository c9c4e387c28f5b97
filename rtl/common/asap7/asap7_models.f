rtl/common/asap7/fakeram7_2048x39.v
rtl/common/asap7/fakeram7_256x34.v
rtl/common/asap7/fakeram7_256x32.v
rtl/common/asap7/fakeram7_128x64.v
rtl/common/asap7/fakeregfile_128x64.v
rtl/common/asap7/fakeregfile_64x64.v
rtl/common/asap7/fakeregfile_32x46.v
rtl/common/asap7/ICGx2_ASAP7_75t_R.v
rtl/common/asap7/DFFASRHQNx1_ASAP7_75t_R.v
rtl/common/asap7/DFFHQx4_ASAP7_75t_R.v
